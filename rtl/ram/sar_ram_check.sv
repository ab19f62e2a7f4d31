module sar_ram_check #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 req,
    input logic                 we,
    input logic [AddrWidth-1:0] addr
);

  // There is no reset here, so req may be unknown until the user leaves reset, but never after.
  a_req_stays_known :
  assert property (@(posedge clk) !$isunknown(req) |=> !$isunknown(req))
  else $error("req became unknown");

  a_request_known :
  assert property (@(posedge clk) req |-> !$isunknown({we, addr}))
  else $error("unknown we or addr with req");

  a_address_in_range :
  assert property (@(posedge clk) req |-> 32'(addr) < DEPTH)
  else $error("address %0d past the depth %0d (%0d bits wide)", addr, DEPTH, WIDTH);
endmodule

bind sar_ram_sp sar_ram_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_check (
    .clk (clk),
    .req (port.req),
    .we  (port.we),
    .addr(port.addr)
);
