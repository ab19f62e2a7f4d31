module sar_bpd_seq_chk
  import sar_bpd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    win_valid,
    input window_t win_window,
    input logic    win_start,

    input slot_t slot,

    input logic pass_done,
    input logic pass_converged,
    input logic pass_parity,

    input logic                          end_valid,
    input cause_e                        end_cause,
    input logic                          end_parity,
    input logic    [       LegWidth-1:0] end_leg,
    input logic    [      IterWidth-1:0] end_iteration,
    input logic    [GlobalIterWidth-1:0] end_global,
    input window_t                       end_window,
    input logic                          record_full,

    input logic [  IterWidth-1:0] cfg_t0,
    input logic [  IterWidth-1:0] cfg_t,
    input logic [   LegWidth-1:0] cfg_legs,
    input logic [BudgetWidth-1:0] cfg_budget,
    input logic                   cfg_enable,
    input logic                   cfg_take,

    input logic busy
);

  localparam int unsigned CountWidth = 32;
  localparam int unsigned DelayStages = LatDecision;

  typedef logic [CountWidth-1:0] count_t;

  // reference window
  logic active_q;
  window_t window_q;
  count_t age_q;
  count_t since_end_q;
  count_t rounds;
  count_t commit_rounds;
  count_t period;
  count_t last_iteration;
  logic drained;
  logic allowed;

  // reference pass position
  count_t phase_q;
  count_t pass_q;
  count_t leg_q;
  count_t leg_first_q;
  count_t leg_length;
  logic expected_valid;

  // pass ends issued, oldest last
  logic [DelayStages-1:0] last_q;
  logic [DelayStages-1:0] last_parity_q;
  logic converged_q;

  assign rounds = count_t'(window_q.rounds);
  assign commit_rounds = window_q.final_window ? rounds : count_t'(CommitRounds);
  assign period = 3 * ((rounds < MinPassRounds) ? count_t'(MinPassRounds) : rounds);
  assign last_iteration = count_t'(cfg_t0) + (count_t'(cfg_legs) - 1) * count_t'(cfg_t) - 1;
  assign leg_length = (leg_q == 0) ? count_t'(cfg_t0) : count_t'(cfg_t);
  assign drained = since_end_q >= DrainCycles;
  assign allowed = win_valid && cfg_enable && !record_full && !active_q && drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      since_end_q <= count_t'(DrainCycles);
      age_q <= '0;
      phase_q <= '0;
      pass_q <= '0;
      leg_q <= '0;
      leg_first_q <= '0;
      last_q <= '0;
      last_parity_q <= '0;
      converged_q <= 1'b0;
    end else begin
      if (win_start && !win_window.closing) begin
        active_q <= 1'b1;
      end else if (end_valid) begin
        active_q <= 1'b0;
      end

      if (end_valid) begin
        since_end_q <= 1;
      end else if (since_end_q < DrainCycles) begin
        since_end_q <= since_end_q + 1;
      end

      // position of the cycle that follows
      if (win_start) begin
        age_q <= 1;
        phase_q <= '0;
        pass_q <= '0;
        leg_q <= '0;
        leg_first_q <= '0;
      end else if (active_q) begin
        age_q <= age_q + 1;
        if (phase_q == period - 1) begin
          phase_q <= '0;
          pass_q  <= pass_q + 1;
          if (pass_q + 1 == leg_first_q + leg_length) begin
            leg_q <= leg_q + 1;
            leg_first_q <= pass_q + 1;
          end
        end else begin
          phase_q <= phase_q + 1;
        end
      end

      last_q <= {last_q[DelayStages-2:0], slot.valid && slot.pass_last};
      last_parity_q <= {last_parity_q[DelayStages-2:0], slot.parity};
      converged_q <= pass_done && pass_converged && active_q && !end_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (win_start) begin
      window_q <= win_window;
    end
  end

  // expected slot of this cycle
  assign expected_valid = active_q && !end_valid && phase_q < 3 * rounds &&
      pass_q <= last_iteration;

  // start
  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) win_start |-> allowed)
  else
    $error(
        "start with valid %b enable %b record %b busy %b, %0d cycles after the last end",
        win_valid,
        cfg_enable,
        record_full,
        active_q,
        since_end_q
    );

  a_start_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) allowed |-> win_start)
  else $error("window could start and did not");

  a_take_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_take == win_start)
  else $error("parameter take %b with start %b", cfg_take, win_start);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy == active_q)
  else $error("busy %b, window active %b", busy, active_q);

  // slots
  a_slot_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) slot.valid == expected_valid)
  else
    $error(
        "slot valid %b, expected %b at pass %0d phase %0d",
        slot.valid,
        expected_valid,
        pass_q,
        phase_q
    );

  a_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !slot.valid |-> slot == '0)
  else $error("fields set on a cycle without a slot");

  a_slot_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot.valid |-> slot.cls <= ClassMeas && 3 * count_t'(slot.round) + count_t'(slot.cls) == phase_q)
  else $error("slot round %0d class %0d at phase %0d", slot.round, slot.cls, phase_q);

  a_slot_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot.valid |-> slot.parity == pass_q[0] && slot.zero == (pass_q == 0) &&
      count_t'(slot.leg) == leg_q)
  else
    $error(
        "slot parity %b zero %b leg %0d in pass %0d of leg %0d",
        slot.parity,
        slot.zero,
        slot.leg,
        pass_q,
        leg_q
    );

  a_slot_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot.valid |-> slot.pass_first == (phase_q == 0) &&
      slot.pass_last == (phase_q == 3 * rounds - 1) &&
      slot.top == (count_t'(slot.round) == rounds - 1) &&
      slot.final_window == window_q.final_window &&
      slot.commit == (count_t'(slot.round) < commit_rounds) &&
      slot.carry == (slot.round == RoundWidth'(CarryRound) && !window_q.final_window))
  else $error("slot flags wrong in round %0d class %0d", slot.round, slot.cls);

  // pass results, from the unit that closes the pass
  a_pass_result_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done == last_q[LatPassResult-1])
  else
    $error(
        "pass result %b, pass end issued %0d cycles before %b",
        pass_done,
        LatPassResult,
        last_q[LatPassResult-1]
    );

  a_pass_result_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_done |-> pass_parity == last_parity_q[LatPassResult-1])
  else $error("pass result parity %b", pass_parity);

  // ends
  a_end_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> active_q || (win_start && win_window.closing))
  else $error("window end without a window");

  a_closing_ends_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_start && win_window.closing |-> end_valid && end_cause == CauseSequence &&
      end_window == win_window)
  else $error("closing record did not end in its start cycle");

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |=> !end_valid)
  else $error("window end in two cycles");

  a_end_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && active_q |-> end_window == window_q && end_cause != CauseSequence)
  else $error("window end reports another window or cause %0d", end_cause);

  a_decision_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && active_q && end_cause != CauseBudget |-> last_q[LatDecision-1])
  else $error("decision %0d cycles after no pass end", LatDecision);

  a_converged_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      converged_q |-> end_valid && end_cause == CauseNone)
  else $error("converged pass did not end the window, cause %0d", end_cause);

  a_converged_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && active_q && end_cause == CauseNone |-> converged_q)
  else $error("converged end without a converged pass");

  a_converged_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && active_q && end_cause == CauseNone |-> end_parity == end_global[0])
  else $error("converged parity %b in iteration %0d", end_parity, end_global);

  // budget bound
  a_budget_bound :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> age_q <= count_t'(cfg_budget))
  else $error("window active %0d cycles with budget %0d", age_q, cfg_budget);

  a_budget_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && age_q == count_t'(cfg_budget) |-> end_valid)
  else $error("budget reached without an end");

  a_budget_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && active_q && end_cause == CauseBudget |-> age_q == count_t'(cfg_budget))
  else $error("budget end at age %0d with budget %0d", age_q, cfg_budget);

  // legs bound
  a_legs_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && active_q |-> count_t'(end_global) <= last_iteration && end_leg < cfg_legs &&
      count_t'(end_iteration) < ((end_leg == '0) ? count_t'(cfg_t0) : count_t'(cfg_t)))
  else $error("iteration %0d, leg %0d, %0d within the leg", end_global, end_leg, end_iteration);

  a_legs_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && active_q |-> count_t'(end_global) == ((end_leg == '0) ?
      count_t'(end_iteration) :
      count_t'(cfg_t0) + (count_t'(end_leg) - 1) * count_t'(cfg_t) + count_t'(end_iteration)))
  else $error("iteration %0d reported as leg %0d, %0d", end_global, end_leg, end_iteration);

  a_legs_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && active_q && end_cause == CauseLegs |-> count_t'(end_global) == last_iteration)
  else $error("legs failure in iteration %0d", end_global);

endmodule
