interface sar_rfs_evq_if;
  import sar_rfs_pkg::*;

  // enqueue from the core
  logic                 push;
  logic [PortWidth-1:0] port;
  logic [MaskWidth-1:0] mask;
  logic [CodeWidth-1:0] code;
  time_t                event_time;

  // flush at an error halt or a stop: events after the current timer value are discarded
  logic                 flush;
  time_t                timer;

  // port state in this cycle
  logic [    Ports-1:0] full;
  logic                 empty;

  modport core(
      output push,
      output port,
      output mask,
      output code,
      output event_time,
      output flush,
      output timer,
      input full,
      input empty
  );
  modport queue(
      input push,
      input port,
      input mask,
      input code,
      input event_time,
      input flush,
      input timer,
      output full,
      output empty
  );
endinterface
