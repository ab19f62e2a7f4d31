// correction edges from sar_peel; sar_commit takes one in every cycle
interface sar_corr_if;
  import sar_pkg::*;

  logic valid;
  edge_ref_t edge_ref;

  modport src(output valid, edge_ref);
  modport sink(input valid, edge_ref);
  modport monitor(input valid, edge_ref);
endinterface
