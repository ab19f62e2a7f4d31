// sar_seq with its interfaces brought out as plain ports
module sar_seq_ports
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic open_req,
    input logic open_closing,
    input round_index_t first_round,
    input logic last_round_seen,
    input logic win_ready,
    input logic win_final,
    input logic [4:0] win_rounds,
    input logic seq_close,
    output logic win_end,

    input logic top_open,
    input round_t last_round,
    input logic extract_done,
    input logic fail_defect,
    input logic seed_idle,
    input logic grow_done,
    input logic grow_idle,
    input logic fail_edge,
    input logic uf_idle,
    input logic graph_idle,
    input logic peel_done,
    input logic peel_idle,
    input logic fail_peel,
    input logic commit_done,
    input logic [1:0] queue_count,
    output phase_e phase,
    output logic open,
    output logic grow_start,
    output logic peel_start,
    output logic abort,
    output logic clear,
    output logic commit_req,
    output logic rec_failed,
    output cause_e rec_cause,
    output logic rec_final,
    output logic rec_last,
    output logic rec_timed,
    output logic [4:0] rec_rounds,
    output round_index_t rec_first_round,
    output logic [3:0] rec_generation,

    input logic [BudgetWidth-1:0] shadow_budget,
    input logic budget_pending,
    input logic [3:0] generation,
    input logic rec_taken,
    input logic rec_timed_in,
    output logic apply,
    output logic win_open,
    output logic win_ready_out,
    output logic lat_valid,
    output logic [LatencyWidth-1:0] lat_value
);

  logic reset_n;

  // a sequential proof starts in reset
`ifdef RESET_FIRST
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign reset_n = rst_n && started_q;
`else
  assign reset_n = rst_n;
`endif

  sar_win_if win ();
  sar_ctrl_if ctrl ();
  sar_csr_if csr ();

  assign win.open_req = open_req;
  assign win.open_closing = open_closing;
  assign win.first_round = first_round;
  assign win.last_round_seen = last_round_seen;
  assign win.win_ready = win_ready;
  assign win.win_final = win_final;
  assign win.win_rounds = win_rounds;
  assign win.seq_close = seq_close;
  assign win_end = win.win_end;

  assign ctrl.top_open = top_open;
  assign ctrl.last_round = last_round;
  assign ctrl.extract_done = extract_done;
  assign ctrl.fail_defect = fail_defect;
  assign ctrl.seed_idle = seed_idle;
  assign ctrl.grow_done = grow_done;
  assign ctrl.grow_idle = grow_idle;
  assign ctrl.fail_edge = fail_edge;
  assign ctrl.uf_idle = uf_idle;
  assign ctrl.graph_idle = graph_idle;
  assign ctrl.peel_done = peel_done;
  assign ctrl.peel_idle = peel_idle;
  assign ctrl.fail_peel = fail_peel;
  assign ctrl.commit_done = commit_done;
  assign ctrl.queue_count = queue_count;
  assign phase = ctrl.phase;
  assign open = ctrl.open;
  assign grow_start = ctrl.grow_start;
  assign peel_start = ctrl.peel_start;
  assign abort = ctrl.abort;
  assign clear = ctrl.clear;
  assign commit_req = ctrl.commit_req;
  assign rec_failed = ctrl.rec_failed;
  assign rec_cause = ctrl.rec_cause;
  assign rec_final = ctrl.rec_final;
  assign rec_last = ctrl.rec_last;
  assign rec_timed = ctrl.rec_timed;
  assign rec_rounds = ctrl.rec_rounds;
  assign rec_first_round = ctrl.rec_first_round;
  assign rec_generation = ctrl.rec_generation;

  assign csr.shadow_budget = shadow_budget;
  assign csr.budget_pending = budget_pending;
  assign csr.generation = generation;
  assign csr.rec_taken = rec_taken;
  assign csr.rec_timed = rec_timed_in;
  assign apply = csr.apply;
  assign win_open = csr.win_open;
  assign win_ready_out = csr.win_ready;
  assign lat_valid = csr.lat_valid;
  // sar_csr reads the latency only with lat_valid
  assign lat_value = csr.lat_valid ? csr.lat_value : '0;

  sar_seq u_seq (
      .clk  (clk),
      .rst_n(reset_n),
      .win  (win.seq),
      .ctrl (ctrl.seq),
      .csr  (csr.seq)
  );
endmodule
