interface sar_bpd_dec_if;
  import sar_bpd_pkg::*;

  // flip mask of the committed rounds and carry, one copy per iteration parity
  logic [DataQubits-1:0] flip [2];
  logic [     Lanes-1:0] carry[2];

  modport var_lane(output flip, output carry);
  modport commit(input flip, input carry);
endinterface
