module sar_ram_sp
  import sar_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    sar_ram_if.mem port
);

  if (WIDTH * DEPTH <= FlopMaxBits) begin : g_flops
    sar_ram_flop #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .req  (port.req),
        .we   (port.we),
        .addr (port.addr),
        .wdata(port.wdata),
        .rdata(port.rdata)
    );
  end else begin : g_macros
    sar_ram_tiled #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .req  (port.req),
        .we   (port.we),
        .addr (port.addr),
        .wdata(port.wdata),
        .rdata(port.rdata)
    );
  end
endmodule
