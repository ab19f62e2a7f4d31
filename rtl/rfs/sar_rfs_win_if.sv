interface sar_rfs_win_if #(
    parameter int unsigned AddrWidth = 8
);
  // word access to a RAM window, read data in the cycle after the request
  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [         31:0] wdata;
  logic [         31:0] rdata;

  modport csr(output req, output we, output addr, output wdata, input rdata);
  modport mem(input req, input we, input addr, input wdata, output rdata);
endinterface
