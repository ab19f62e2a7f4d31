interface sar_bpd_win_if;
  import sar_bpd_pkg::*;

  // head of the window queue; the sequencer takes it in the start cycle
  logic    valid;
  window_t window;
  logic    start;

  modport ingest(output valid, output window, input start);
  modport seq(input valid, input window, output start);
endinterface
