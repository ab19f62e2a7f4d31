module sar_seq_formal
  import sar_pkg::*;
#(
    parameter int unsigned BUDGET_WIDTH = 6,
    parameter int unsigned BUDGET_RESET = 48,
    parameter int unsigned ABORT_LATENCY = AbortLatency,
    parameter int unsigned LATENCY_WIDTH = 4,
    parameter int unsigned STAMP_DEPTH = StampDepth,
    parameter int unsigned ABORT_IDLE = 16,
    parameter int unsigned COMMIT_BOUND = 4,
    parameter int unsigned PORT_WINDOWS = 4,
    localparam int unsigned StampCountWidth = $clog2(STAMP_DEPTH + 1)
) (
    input logic clk,

    // free choices of ingest, the engine units, the output and the registers
    input logic pick_open_req,
    input logic pick_open_closing,
    input logic pick_last_round,
    input logic pick_seq_close,
    input logic pick_final,
    input logic [4:0] pick_rounds,
    input logic pick_extract_done,
    input logic pick_fail_defect,
    input logic pick_seed_idle,
    input logic pick_grow_done,
    input logic pick_grow_idle,
    input logic pick_fail_edge,
    input logic pick_uf_idle,
    input logic pick_graph_idle,
    input logic pick_peel_done,
    input logic pick_peel_idle,
    input logic pick_fail_peel,
    input logic pick_commit_done,
    input logic pick_record_taken,
    input logic [BUDGET_WIDTH-1:0] pick_budget,
    input logic pick_budget_pending
);

  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned TakenWidth = $clog2(PORT_WINDOWS + 1);
  localparam int unsigned ElapsedWidth = BUDGET_WIDTH + 2;
  localparam int unsigned AbortAgeWidth = $clog2(ABORT_IDLE + 2);
  localparam int unsigned CommitAgeWidth = $clog2(COMMIT_BOUND + 2);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  sar_win_if win ();
  sar_ctrl_if ctrl ();
  sar_csr_if csr ();

  sar_seq #(
      .BUDGET_WIDTH (BUDGET_WIDTH),
      .BUDGET_RESET (BUDGET_RESET),
      .ABORT_LATENCY(ABORT_LATENCY),
      .LATENCY_WIDTH(LATENCY_WIDTH),
      .STAMP_DEPTH  (STAMP_DEPTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .win  (win.seq),
      .ctrl (ctrl.seq),
      .csr  (csr.seq)
  );

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // ingest: windows whose last round the port has taken and that have not ended
  logic window_idle_q;
  logic opening;
  logic closing_q;
  logic [TakenWidth-1:0] taken_q;
  logic last_round_q;
  logic ending_timed;

  assign opening = window_idle_q && win.open_req && ctrl.queue_count < 2'(QueueDepth);
  assign ending_timed = win.win_end && !closing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_idle_q <= 1'b1;
      closing_q <= 1'b0;
      taken_q <= '0;
      last_round_q <= 1'b0;
    end else begin
      if (opening) begin
        window_idle_q <= 1'b0;
        closing_q <= win.open_closing;
      end else if (win.win_end) begin
        window_idle_q <= 1'b1;
        closing_q <= 1'b0;
      end else if (win.seq_close) begin
        closing_q <= 1'b1;
      end
      taken_q <= taken_q + TakenWidth'(pick_last_round) - TakenWidth'(ending_timed);
      last_round_q <= pick_last_round;
    end
  end

  // The open window is the oldest, so it is ready as soon as any last round is taken.
  assign win.open_req = pick_open_req;
  assign win.open_closing = pick_open_closing;
  assign win.first_round = '0;
  assign win.last_round_seen = last_round_q;
  assign win.win_ready = (window_idle_q ? win.open_closing : closing_q) || taken_q != '0;
  assign win.win_final = pick_final;
  assign win.win_rounds = pick_rounds;
  assign win.seq_close = pick_seq_close;

  always_comb begin
    if (rst_n) begin
      assume (!pick_last_round || 32'(taken_q) < PORT_WINDOWS);
      assume (!pick_seq_close || (!window_idle_q && !win.win_ready && !win.win_end));
    end
  end

  // output queue of two records, each with its timed bit
  logic [QueueCountWidth-1:0] queue_count_q;
  logic [QueueDepth-1:0] queue_timed_q;
  logic queue_push;
  logic queue_pop;

  assign queue_push = ctrl.commit_done;
  assign queue_pop  = pick_record_taken && queue_count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_timed_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + QueueCountWidth'(queue_push) - QueueCountWidth'(queue_pop);
      if (queue_pop) begin
        queue_timed_q <= {1'b0, queue_timed_q[QueueDepth-1:1]};
      end
      if (queue_push) begin
        queue_timed_q[32'(queue_count_q)-32'(queue_pop)] <= ctrl.rec_timed;
      end
    end
  end

  assign ctrl.queue_count = queue_count_q;
  assign csr.rec_taken = queue_pop;
  assign csr.rec_failed = 1'b0;
  assign csr.rec_cause = CAUSE_NONE;
  assign csr.rec_timed = queue_pop && queue_timed_q[0];
  assign csr.queued = queue_count_q;

  // commit_done once within COMMIT_BOUND cycles of commit_req
  logic commit_wait_q;
  logic [CommitAgeWidth-1:0] commit_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_wait_q <= 1'b0;
      commit_age_q  <= '0;
    end else if (ctrl.commit_req) begin
      commit_wait_q <= 1'b1;
      commit_age_q  <= CommitAgeWidth'(1);
    end else if (ctrl.commit_done) begin
      commit_wait_q <= 1'b0;
    end else if (commit_wait_q) begin
      commit_age_q <= commit_age_q + 1'b1;
    end
  end

  assign ctrl.commit_done = commit_wait_q &&
      (pick_commit_done || 32'(commit_age_q) >= COMMIT_BOUND);

  // every unit idle within ABORT_IDLE cycles of an abort
  logic draining_q;
  logic idle_seen_q;
  logic [AbortAgeWidth-1:0] abort_age_q;
  logic force_idle;
  logic all_idle;

  assign all_idle = ctrl.seed_idle && ctrl.grow_idle && ctrl.uf_idle && ctrl.graph_idle &&
      ctrl.peel_idle;
  assign force_idle = draining_q && !idle_seen_q && 32'(abort_age_q) >= ABORT_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n || win.win_end) begin
      draining_q  <= 1'b0;
      idle_seen_q <= 1'b0;
      abort_age_q <= '0;
    end else if (ctrl.abort) begin
      draining_q  <= 1'b1;
      idle_seen_q <= 1'b0;
      abort_age_q <= AbortAgeWidth'(1);
    end else if (draining_q) begin
      idle_seen_q <= idle_seen_q || all_idle;
      if (32'(abort_age_q) <= ABORT_IDLE) begin
        abort_age_q <= abort_age_q + 1'b1;
      end
    end
  end

  assign ctrl.top_open = 1'b1;
  assign ctrl.last_round = round_t'(WindowRounds - 1);
  assign ctrl.extract_done = pick_extract_done;
  assign ctrl.fail_defect = pick_fail_defect;
  assign ctrl.seed_idle = pick_seed_idle || force_idle;
  assign ctrl.grow_done = pick_grow_done;
  assign ctrl.grow_idle = pick_grow_idle || force_idle;
  assign ctrl.fail_edge = pick_fail_edge;
  assign ctrl.uf_idle = pick_uf_idle || force_idle;
  assign ctrl.graph_idle = pick_graph_idle || force_idle;
  assign ctrl.peel_done = pick_peel_done;
  assign ctrl.peel_idle = pick_peel_idle || force_idle;
  assign ctrl.fail_peel = pick_fail_peel;

  // registers; a budget write below the minimum is raised to it
  assign csr.shadow_budget = BudgetWidth'(pick_budget);
  assign csr.budget_pending = pick_budget_pending;
  assign csr.generation = '0;

  always_comb begin
    assume (32'(pick_budget) >= ABORT_LATENCY);
  end

  // budget of the open window, and cycles since its budget start
  logic [BUDGET_WIDTH-1:0] budget_q;
  logic budget_open_q;
  logic budget_started_q;
  logic [ElapsedWidth-1:0] elapsed_q;
  logic over_budget;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_q <= BUDGET_WIDTH'(BUDGET_RESET);
      budget_open_q <= 1'b0;
      budget_started_q <= 1'b0;
      elapsed_q <= '0;
    end else begin
      if (csr.apply && csr.budget_pending) begin
        budget_q <= csr.shadow_budget[BUDGET_WIDTH-1:0];
      end
      if (ctrl.open) begin
        budget_open_q <= 1'b1;
      end else if (win.win_end) begin
        budget_open_q <= 1'b0;
      end
      if (win.win_end) begin
        budget_started_q <= 1'b0;
        elapsed_q <= '0;
      end else if (budget_started_q) begin
        elapsed_q <= (&elapsed_q) ? elapsed_q : elapsed_q + 1'b1;
      end else if ((budget_open_q || ctrl.open) && win.win_ready) begin
        budget_started_q <= 1'b1;
        elapsed_q <= ElapsedWidth'(1);
      end
    end
  end

  assign over_budget = win.win_end && budget_started_q && 32'(elapsed_q) > 32'(budget_q);

  // timestamp queue
  logic stamp_overflow;
  logic stamp_underflow;

  assign stamp_overflow = u_dut.stamp_push && !u_dut.stamp_pop &&
      32'(u_dut.stamp_count_q) >= STAMP_DEPTH;
  assign stamp_underflow = csr.rec_taken && csr.rec_timed &&
      32'(u_dut.stamp_count_q) <= 32'(u_dut.stamp_pop);

  always_comb begin
    if (rst_n) begin
      f_window_within_budget : assert (!over_budget);
      f_stamp_no_overflow : assert (!stamp_overflow);
      f_stamp_no_underflow : assert (!stamp_underflow);
      f_record_reserved : assert (!(queue_push && 32'(queue_count_q) >= QueueDepth));
    end
  end

  // the bounds are reached
  always_comb begin
    if (rst_n) begin
      c_budget_used :
      cover (win.win_end && budget_started_q && 32'(elapsed_q) + 8 >= 32'(budget_q));
      c_abort_ready :
      cover (win.win_end && ctrl.rec_failed && budget_started_q && 32'(elapsed_q) >= ABORT_LATENCY);
      c_stamps_full : cover (32'(u_dut.stamp_count_q) == STAMP_DEPTH);
    end
  end
endmodule
