interface sar_rfs_grp_if;
  import sar_rfs_pkg::*;

  // group words, read data in the same cycle
  logic                  we;
  logic [GroupWidth-1:0] group;
  logic [           3:0] word;
  logic [          31:0] wdata;
  logic [          31:0] rdata;

  modport csr(output we, output group, output word, output wdata, input rdata);
  modport result(input we, input group, input word, input wdata, output rdata);
endinterface
