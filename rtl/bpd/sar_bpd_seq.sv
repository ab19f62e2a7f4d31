module sar_bpd_seq
  import sar_bpd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sar_bpd_win_if.seq  win,
    sar_bpd_slot_if.seq slot,
    sar_bpd_pass_if.seq pass,
    sar_bpd_end_if.seq  window_end,
    sar_bpd_cfg_if.seq  cfg,
    sar_bpd_evt_if.seq  evt
);

  localparam int unsigned DrainWidth = $clog2(DrainCycles);
  localparam int unsigned ResultStages = LatPassResult;

  typedef logic [RoundWidth-1:0] round_t;
  typedef logic [GlobalIterWidth-1:0] global_t;

  // start and drain
  logic start;
  logic closing_start;
  logic ended;
  logic busy_q;
  logic [DrainWidth-1:0] drain_q;

  // window shape
  window_t window_q;
  round_t top_round_q;
  round_t pass_top_q;
  round_t commit_rounds_q;
  logic final_q;

  // issue position
  logic issue_q;
  logic issue_d;
  round_t round_q;
  round_t round_d;
  logic [1:0] cls_q;
  logic [1:0] cls_d;
  global_t pass_q;
  global_t pass_d;
  logic [LegWidth-1:0] leg_q;
  logic [LegWidth-1:0] leg_d;
  logic [IterWidth-1:0] iter_q;
  logic [IterWidth-1:0] iter_d;
  logic zero_q;
  logic zero_d;
  logic class_wrap;
  logic pass_wrap;
  logic [IterWidth-1:0] leg_iterations;
  logic leg_wrap;
  logic pass_final;
  slot_t slot_q;
  slot_t slot_d;

  // pending pass result
  logic [ResultStages-1:0] result_due_q;
  logic [LegWidth-1:0] result_leg_q;
  logic [IterWidth-1:0] result_iter_q;
  global_t result_pass_q;
  logic result_final_q;

  // decision and budget
  logic [BudgetWidth-1:0] budget_count_q;
  logic converged;
  logic decision;
  logic budget_out;
  logic end_q;
  logic end_d;
  cause_e cause_q;
  cause_e cause_d;
  logic pass_parity_q;

  // start
  assign start = !busy_q && drain_q == '0 && win.valid && cfg.enable && !window_end.record_full;
  assign closing_start = start && win.window.closing;
  assign ended = end_q || closing_start;

  assign win.start = start;
  assign cfg.take = start;
  assign evt.busy = busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      drain_q <= '0;
    end else begin
      if (start && !win.window.closing) begin
        busy_q <= 1'b1;
      end else if (end_q) begin
        busy_q <= 1'b0;
      end
      if (ended) begin
        drain_q <= DrainWidth'(DrainCycles - 1);
      end else if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end
    end
  end

  // window shape
  always_ff @(posedge clk) begin
    if (start) begin
      window_q <= win.window;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_round_q <= '0;
      pass_top_q <= '0;
      commit_rounds_q <= '0;
      final_q <= 1'b0;
    end else if (start) begin
      top_round_q <= win.window.rounds - 1'b1;
      pass_top_q <= (win.window.rounds < RoundWidth'(MinPassRounds)) ?
          RoundWidth'(MinPassRounds - 1) : win.window.rounds - 1'b1;
      commit_rounds_q <= win.window.final_window ? win.window.rounds : RoundWidth'(CommitRounds);
      final_q <= win.window.final_window;
    end
  end

  // position of the next slot
  assign class_wrap = cls_q == ClassMeas;
  assign pass_wrap = class_wrap && round_q == pass_top_q;
  assign leg_iterations = (leg_q == '0) ? cfg.t0 : cfg.t;
  assign leg_wrap = iter_q + 1'b1 == leg_iterations;
  assign pass_final = leg_wrap && leg_q == cfg.legs - 1'b1;

  always_comb begin
    issue_d = issue_q;
    round_d = round_q;
    cls_d   = cls_q;
    pass_d  = pass_q;
    leg_d   = leg_q;
    iter_d  = iter_q;
    zero_d  = zero_q;
    if (start) begin
      issue_d = !win.window.closing;
      round_d = '0;
      cls_d   = ClassLeft;
      pass_d  = '0;
      leg_d   = '0;
      iter_d  = '0;
      zero_d  = 1'b1;
    end else if (issue_q) begin
      if (!class_wrap) begin
        cls_d = cls_q + 1'b1;
      end else if (!pass_wrap) begin
        cls_d   = ClassLeft;
        round_d = round_q + 1'b1;
      end else begin
        cls_d   = ClassLeft;
        round_d = '0;
        pass_d  = pass_q + 1'b1;
        zero_d  = 1'b0;
        issue_d = !pass_final;
        if (leg_wrap) begin
          leg_d  = leg_q + 1'b1;
          iter_d = '0;
        end else begin
          iter_d = iter_q + 1'b1;
        end
      end
      if (end_d) begin
        issue_d = 1'b0;
      end
    end
  end

  // The first slot of a window is built from the queue head, because the shape registers load
  // in the same cycle.
  always_comb begin
    if (start) begin
      slot_d = '{
          valid: !win.window.closing,
          round: '0,
          cls: ClassLeft,
          zero: 1'b1,
          parity: 1'b0,
          leg: '0,
          pass_first: 1'b1,
          pass_last: 1'b0,
          top: win.window.rounds == RoundWidth'(1),
          final_window: win.window.final_window,
          commit: 1'b1,
          carry: 1'b0
      };
    end else begin
      slot_d = '{
          valid: issue_d && round_d <= top_round_q,
          round: round_d,
          cls: cls_d,
          zero: zero_d,
          parity: pass_d[0],
          leg: leg_d,
          pass_first: round_d == '0 && cls_d == ClassLeft,
          pass_last: round_d == top_round_q && cls_d == ClassMeas,
          top: round_d == top_round_q,
          final_window: final_q,
          commit: round_d < commit_rounds_q,
          carry: round_d == RoundWidth'(CarryRound) && !final_q
      };
    end
    if (!slot_d.valid) begin
      slot_d = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      round_q <= '0;
      cls_q   <= ClassLeft;
      pass_q  <= '0;
      leg_q   <= '0;
      iter_q  <= '0;
      zero_q  <= 1'b0;
      slot_q  <= '0;
    end else begin
      issue_q <= issue_d;
      round_q <= round_d;
      cls_q   <= cls_d;
      pass_q  <= pass_d;
      leg_q   <= leg_d;
      iter_q  <= iter_d;
      zero_q  <= zero_d;
      slot_q  <= slot_d;
    end
  end

  assign slot.slot = slot_q;

  // pending pass result, at most one because a pass lasts at least 18 cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_due_q <= '0;
    end else begin
      result_due_q <= {result_due_q[ResultStages-2:0], slot_q.valid && slot_q.pass_last};
    end
  end

  // cleared at start so that a budget end before the first result reports zeros
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      result_leg_q   <= '0;
      result_iter_q  <= '0;
      result_pass_q  <= '0;
      result_final_q <= 1'b0;
    end else if (slot_q.valid && slot_q.pass_last) begin
      result_leg_q   <= leg_q;
      result_iter_q  <= iter_q;
      result_pass_q  <= pass_q;
      result_final_q <= pass_final;
    end
  end

  // decision and budget
  // The count runs one cycle ahead, so that the budget end registers in the cycle before.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_count_q <= '0;
    end else if (start) begin
      budget_count_q <= BudgetWidth'(2);
    end else if (busy_q) begin
      budget_count_q <= budget_count_q + 1'b1;
    end
  end

  assign converged = pass.done && pass.converged;
  assign decision = result_due_q[ResultStages-1] && (converged || result_final_q);
  assign budget_out = budget_count_q == cfg.budget;
  assign end_d = busy_q && !end_q && (decision || budget_out);

  always_comb begin
    if (decision) begin
      cause_d = converged ? CauseNone : CauseLegs;
    end else begin
      cause_d = CauseBudget;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_q <= 1'b0;
      cause_q <= CauseNone;
      pass_parity_q <= 1'b0;
    end else begin
      end_q <= end_d;
      cause_q <= cause_d;
      pass_parity_q <= pass.parity;
    end
  end

  // window end, a closing record straight from the queue head
  always_comb begin
    window_end.valid = ended;
    window_end.cause = CauseSequence;
    window_end.parity = 1'b0;
    window_end.leg = '0;
    window_end.iteration = '0;
    window_end.global_iteration = '0;
    window_end.window = win.window;
    if (busy_q) begin
      window_end.cause = cause_q;
      window_end.parity = pass_parity_q;
      window_end.leg = result_leg_q;
      window_end.iteration = result_iter_q;
      window_end.global_iteration = result_pass_q;
      window_end.window = window_q;
    end
  end

endmodule
