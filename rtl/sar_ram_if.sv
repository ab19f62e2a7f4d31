interface sar_ram_if #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 64
);
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  modport user(output req, output we, output addr, output wdata, input rdata);
  modport mem(input req, input we, input addr, input wdata, output rdata);
endinterface
