interface sar_rfs_ctl_if;
  import sar_rfs_pkg::*;

  // register control, start and stop are single-cycle requests of an accepted write
  logic                           start;
  logic                           stop;
  logic                           arm;
  logic [ProgramAddrWidth-1:0]    entry;
  logic [TimeoutWidth-1:0]        timeout;

  // core status
  core_state_e                    state;
  cause_e                         cause;
  pc_t                            pc;
  timer_t                         halt_time;

  // CLEAR_ERRORS sets the cause to none
  logic                           clear_errors;

  modport csr(
      output start,
      output stop,
      output arm,
      output entry,
      output timeout,
      output clear_errors,
      input state,
      input cause,
      input pc,
      input halt_time
  );
  modport core(
      input start,
      input stop,
      input arm,
      input entry,
      input timeout,
      input clear_errors,
      output state,
      output cause,
      output pc,
      output halt_time
  );
endinterface
