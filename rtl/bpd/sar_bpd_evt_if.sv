interface sar_bpd_evt_if;
  import sar_bpd_pkg::*;

  // events for the counters, each registered once by its source (seen in the cycle after it)
  logic                         beat;
  logic                         seq_error;
  logic                         record;
  logic                         record_closing;
  cause_e                       record_cause;
  logic   [GlobalIterWidth-1:0] record_iteration;
  logic   [     StampWidth-1:0] record_latency;

  // live state for STATUS
  logic                         resync;
  logic                         run;
  logic                         busy;
  logic                         record_waiting;
  logic   [      RingWidth-1:0] rounds;
  logic   [                2:0] queued;

  modport ingest(
      output beat,
      output seq_error,
      output resync,
      output run,
      output rounds,
      output queued
  );
  modport seq(output busy);
  modport commit(
      output record,
      output record_closing,
      output record_cause,
      output record_iteration,
      output record_latency,
      output record_waiting
  );
  modport csr(
      input beat,
      input seq_error,
      input record,
      input record_closing,
      input record_cause,
      input record_iteration,
      input record_latency,
      input resync,
      input run,
      input busy,
      input record_waiting,
      input rounds,
      input queued
  );
endinterface
