module sar_bpd_seq_formal
  import sar_bpd_pkg::*;
#(
    localparam int unsigned SinceWidth = $clog2(2 * DrainCycles)
) (
    input logic clk,

    // free choices of ingest, the check unit, the commit unit and the registers
    input logic                      pick_valid,
    input window_t                   pick_window,
    input logic                      pick_done,
    input logic                      pick_converged,
    input logic                      pick_parity,
    input logic                      pick_taken,
    input logic                      pick_enable,
    input logic    [  IterWidth-1:0] pick_t0,
    input logic    [  IterWidth-1:0] pick_t,
    input logic    [   LegWidth-1:0] pick_legs,
    input logic    [BudgetWidth-1:0] pick_budget
);

  typedef logic [RoundWidth-1:0] round_t;
  typedef logic [BudgetWidth-1:0] age_t;
  typedef logic [SinceWidth-1:0] since_t;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  sar_bpd_win_if win ();
  sar_bpd_slot_if slot ();
  sar_bpd_pass_if pass ();
  sar_bpd_end_if window_end ();
  sar_bpd_cfg_if cfg ();
  sar_bpd_evt_if evt ();

  sar_bpd_seq u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .win       (win.seq),
      .slot      (slot.seq),
      .pass      (pass.seq),
      .window_end(window_end.seq),
      .cfg       (cfg.seq),
      .evt       (evt.seq)
  );

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // The queue head stays until it starts and is a window that ingest declares. The active
  // parameters change only at the end of a start cycle and keep their minimums.
  logic settled_q;
  logic head_valid_q;
  window_t head_q;
  logic start_q;
  logic [IterWidth-1:0] t0_q;
  logic [IterWidth-1:0] t_q;
  logic [LegWidth-1:0] legs_q;
  logic [BudgetWidth-1:0] budget_q;

  assign win.valid = pick_valid;
  assign win.window = pick_window;
  assign pass.done = pick_done;
  assign pass.converged = pick_converged;
  assign pass.parity = pick_parity;
  assign cfg.enable = pick_enable;
  assign cfg.t0 = pick_t0;
  assign cfg.t = pick_t;
  assign cfg.legs = pick_legs;
  assign cfg.budget = pick_budget;

  always_ff @(posedge clk) begin
    settled_q <= rst_n;
    head_valid_q <= rst_n && win.valid && !win.start;
    head_q <= win.window;
    start_q <= win.start;
    t0_q <= cfg.t0;
    t_q <= cfg.t;
    legs_q <= cfg.legs;
    budget_q <= cfg.budget;
  end

  always_comb begin
    if (rst_n) begin
      assume (!head_valid_q || (win.valid && win.window == head_q));
      assume (!win.valid || (win.window.rounds != '0 &&
                             win.window.rounds <= round_t'(WindowRounds) &&
                             (win.window.closing || win.window.final_window ||
                              win.window.rounds == round_t'(WindowRounds)) &&
                             !(win.window.closing && win.window.final_window)));
      assume (cfg.budget >= BudgetWidth'(BudgetMin) && cfg.t0 != '0 && cfg.t != '0 &&
              cfg.legs != '0);
      assume (!settled_q || start_q || (cfg.t0 == t0_q && cfg.t == t_q && cfg.legs == legs_q &&
                                        cfg.budget == budget_q));
    end
  end

  // record register of the commit unit, full from the second cycle after an end until taken
  logic staged_q;
  logic record_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_q <= 1'b0;
      record_q <= 1'b0;
    end else begin
      staged_q <= window_end.valid;
      if (staged_q) begin
        record_q <= 1'b1;
      end else if (pick_taken) begin
        record_q <= 1'b0;
      end
    end
  end

  assign window_end.record_full = record_q;

  // window in progress, its age and the cycles since the last end
  logic   start;
  logic   closing_start;
  logic   active_q;
  age_t   age_q;
  since_t since_end_q;
  logic   ended_q;
  logic   drained;

  assign start = win.start;
  assign closing_start = start && win.window.closing;
  assign drained = since_end_q >= since_t'(DrainCycles);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      age_q <= '0;
      since_end_q <= since_t'(DrainCycles);
      ended_q <= 1'b0;
    end else begin
      if (start && !closing_start) begin
        active_q <= 1'b1;
        age_q <= age_t'(1);
      end else if (window_end.valid) begin
        active_q <= 1'b0;
      end else if (active_q) begin
        age_q <= age_q + 1'b1;
      end
      if (window_end.valid) begin
        since_end_q <= since_t'(1);
        ended_q <= 1'b1;
      end else if (!(&since_end_q)) begin
        since_end_q <= since_end_q + 1'b1;
      end
    end
  end

  // properties
  logic can_start;

  assign can_start = win.valid && cfg.enable && !record_q && !active_q && drained;

  always_comb begin
    if (rst_n) begin
      f_budget_bound : assert (!active_q || age_q <= cfg.budget);
      f_budget_end : assert (!(active_q && age_q == cfg.budget) || window_end.valid);
      f_slot_window : assert (!slot.slot.valid || (active_q && !window_end.valid));
      f_start_allowed : assert (!start || can_start);
      f_start_prompt : assert (!can_start || start);
      f_closing_ends :
      assert (!closing_start || (window_end.valid && window_end.cause == CauseSequence &&
                                 window_end.window == win.window));
      f_end_window : assert (!window_end.valid || active_q || closing_start);
      f_busy : assert (evt.busy == active_q);
    end
  end

  // invariants
  always_comb begin
    if (rst_n) begin
      f_budget_count : assert (!active_q || u_dut.budget_count_q == age_q + 1'b1);
      f_drain :
      assert (32'(u_dut.drain_q) == (drained ? 0 : DrainCycles - 32'(since_end_q)) &&
              since_end_q != '0);
      f_issue : assert (!u_dut.issue_q || (active_q && !u_dut.end_q));
      f_slot_issue : assert (!u_dut.slot_q.valid || u_dut.issue_q);
      f_end_busy : assert (!u_dut.end_q || active_q);
    end
  end

  // covers
  always_comb begin
    if (rst_n) begin
      c_budget_end : cover (window_end.valid && active_q && window_end.cause == CauseBudget);
      c_converged_end : cover (window_end.valid && active_q && window_end.cause == CauseNone);
      c_legs_end : cover (window_end.valid && active_q && window_end.cause == CauseLegs);
      c_closing_end : cover (closing_start);
      c_start_after_drain : cover (start && ended_q && since_end_q == since_t'(DrainCycles));
    end
  end
endmodule
