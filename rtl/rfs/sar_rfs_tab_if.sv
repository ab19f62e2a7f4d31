interface sar_rfs_tab_if;
  import sar_rfs_pkg::*;

  // table window, word 2q for the weights and 2q + 1 for the threshold of qubit q, read data in
  // the cycle after the request
  logic                  readout_en;
  logic                  req;
  logic                  we;
  logic [QubitWidth:0]   addr;
  logic [          31:0] wdata;
  logic [          31:0] rdata;

  modport csr(output readout_en, output req, output we, output addr, output wdata, input rdata);
  modport disc(input readout_en, input req, input we, input addr, input wdata, output rdata);
endinterface
