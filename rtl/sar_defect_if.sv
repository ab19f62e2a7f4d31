// defects of the open window in ascending vertex order, for seeding
interface sar_defect_if;
  import sar_pkg::*;

  logic valid;
  logic ready;
  coord_t vertex;

  modport src(output valid, vertex, input ready);
  modport sink(input valid, vertex, output ready);
  modport monitor(input valid, vertex, ready);
endinterface
