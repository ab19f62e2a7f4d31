interface sar_rfs_cnt_if;
  import sar_rfs_pkg::*;

  // counter increments and sticky status events of this cycle, by source unit
  logic [EventCountWidth-1:0] events;
  logic                       late;
  logic                       done;
  logic                       error;
  logic                       iq;
  logic                       iq_drop;
  logic                       duplicate;
  logic [   MissingWidth-1:0] missing;
  types_t                     rounds;
  types_t                     overrun;
  types_t                     records;
  types_t                     failed;
  logic                       invalid_set;

  modport event_queue(output events);
  modport core(output late, output done, output error);
  modport disc(output iq, output iq_drop);
  modport round(output duplicate, output missing, output rounds, output overrun);
  modport frame(output records, output failed, output invalid_set);
  modport csr(
      input events,
      input late,
      input done,
      input error,
      input iq,
      input iq_drop,
      input duplicate,
      input missing,
      input rounds,
      input overrun,
      input records,
      input failed,
      input invalid_set
  );
endinterface
