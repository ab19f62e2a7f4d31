// register values and events between sar_csr and the units
interface sar_csr_if;
  import sar_pkg::*;

  // from sar_csr
  weight_table_t shadow_weights;
  logic weights_pending;
  logic [BudgetWidth-1:0] shadow_budget;
  logic budget_pending;
  logic [3:0] generation;

  // from sar_seq
  logic apply;
  logic win_open;
  logic win_ready;
  logic lat_valid;
  logic [LatencyWidth-1:0] lat_value;

  // from sar_graph
  weight_table_t active_weights;

  // from sar_ingest
  logic resync;
  logic run_open;
  logic [1:0] slots_held;
  logic dropped;
  logic seq_err;

  // from sar_commit
  logic rec_taken;
  logic rec_failed;
  cause_e rec_cause;
  logic rec_timed;
  logic [1:0] queued;

  modport csr(
      output shadow_weights, weights_pending, shadow_budget, budget_pending, generation,
      input apply, win_open, win_ready, lat_valid, lat_value, active_weights, resync, run_open,
      input slots_held, dropped, seq_err, rec_taken, rec_failed, rec_cause, rec_timed, queued
  );

  modport seq(
      input shadow_budget, budget_pending, generation, rec_taken, rec_timed,
      output apply, win_open, win_ready, lat_valid, lat_value
  );

  modport graph(input shadow_weights, weights_pending, apply, output active_weights);

  modport ingest(output resync, run_open, slots_held, dropped, seq_err);

  modport commit(output rec_taken, rec_failed, rec_cause, rec_timed, queued);
endinterface
