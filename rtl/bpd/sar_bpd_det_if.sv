interface sar_bpd_det_if;
  import sar_bpd_pkg::*;

  // detection bits of a window round of the started window, two cycles after the request, with
  // the carry applied to window round 0; no request comes in a start cycle
  logic                  req;
  logic [RoundWidth-1:0] round;
  logic [     Lanes-1:0] bits;

  modport check(output req, output round, input bits);
  modport ingest(input req, input round, output bits);
endinterface
