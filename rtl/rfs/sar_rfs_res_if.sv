interface sar_rfs_res_if;
  import sar_rfs_pkg::*;

  // one discriminated result, visible to its users from the next cycle
  logic   valid;
  qubit_t qubit;
  logic   bit_value;

  modport disc(output valid, output qubit, output bit_value);
  modport sink(input valid, input qubit, input bit_value);
endinterface
