module sar_csr_chk
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr
);

  // the requester side of the protocol, with no wait states
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("penable without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("setup phase not followed by its access phase");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(psel && !penable))
  else $error("access phase without its setup phase");

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |=> !penable)
  else $error("access phase longer than one cycle");

  a_pready_reset :
  assert property (@(posedge clk) pready == rst_n)
  else $error("pready %b with rst_n %b", pready, rst_n);

  a_error_in_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && rst_n)
  else $error("pslverr outside an access phase");

endmodule
