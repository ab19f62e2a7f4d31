interface sar_bpd_free_if;
  import sar_bpd_pkg::*;

  // rounds freed and carry handed on by an ended window, one cycle after its end
  logic                  valid;
  logic [RoundWidth-1:0] count;
  logic [     Lanes-1:0] carry;
  logic [StampWidth-1:0] now;

  modport commit(output valid, output count, output carry, input now);
  modport ingest(input valid, input count, input carry, output now);
endinterface
