module sar_ram_flat #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 547,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 req,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  sar_ram_if #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) ram ();

  assign ram.req   = req;
  assign ram.we    = we;
  assign ram.addr  = addr;
  assign ram.wdata = wdata;
  assign rdata     = ram.rdata;

  sar_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk (clk),
      .port(ram.mem)
  );
endmodule
