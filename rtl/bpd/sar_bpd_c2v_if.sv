interface sar_bpd_c2v_if;
  import sar_bpd_pkg::*;

  // check-to-variable messages of a slot, LatC2v cycles after its issue; measurement variables
  // take edge 7 of their own round in side 0 and edge 6 of the round above in side 1
  slot_t slot;
  msg_t  msg  [Lanes][SideEdges];

  modport check(output slot, output msg);
  modport var_lane(input slot, input msg);
endinterface
