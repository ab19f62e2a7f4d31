interface sar_bpd_end_if;
  import sar_bpd_pkg::*;

  // the window that ends in this cycle, and the record register's state
  logic                          valid;
  cause_e                        cause;
  logic                          parity;  // of the converging iteration
  logic    [       LegWidth-1:0] leg;
  logic    [      IterWidth-1:0] iteration;
  logic    [GlobalIterWidth-1:0] global_iteration;
  window_t                       window;
  logic                          record_full;

  modport seq(
      output valid,
      output cause,
      output parity,
      output leg,
      output iteration,
      output global_iteration,
      output window,
      input record_full
  );
  modport commit(
      input valid,
      input cause,
      input parity,
      input leg,
      input iteration,
      input global_iteration,
      input window,
      output record_full
  );
endinterface
