interface sar_bpd_v2c_if;
  import sar_bpd_pkg::*;

  // variable-to-check messages and hard decisions of a slot, LatV2c cycles after its issue
  slot_t             slot;
  msg_t              msg      [Lanes][SideEdges];
  logic  [Lanes-1:0] decision;

  modport var_lane(output slot, output msg, output decision);
  modport check(input slot, input msg, input decision);
endinterface
