interface sar_bpd_det_if;
  import sar_bpd_pkg::*;

  // detection bits of a window round of the started window, in the cycle after the request,
  // with the carry applied to window round 0
  logic                  req;
  logic [RoundWidth-1:0] round;
  logic [     Lanes-1:0] bits;

  modport check(output req, output round, input bits);
  modport ingest(input req, input round, output bits);
endinterface
