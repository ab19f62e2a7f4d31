// peel seeds read from the defect store; rdata follows req by one cycle
interface sar_seedrd_if;
  import sar_pkg::*;

  logic [DefectCountWidth-1:0] count;
  logic req;
  logic [DefectCountWidth-2:0] index;
  coord_t rdata;

  modport store(output count, rdata, input req, index);
  modport reader(input count, rdata, output req, index);
  modport monitor(input count, rdata, req, index);
endinterface
