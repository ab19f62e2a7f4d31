module sar_rfs_core_chk
  import sar_rfs_pkg::*;
  import sar_rfs_core_pkg::*;
#(
    localparam int unsigned UpperWidth = DistanceHighWidth - (WaitDelayWidth - TimeWidth)
) (
    input logic clk,
    input logic rst_n,

    input core_state_e state,
    input logic start,
    input logic stop,
    input logic issue,
    input logic redirect,
    input logic halt_error,
    input logic halt_program,
    input timer_t timer,
    input timer_t halt_time,
    input pc_t pc,

    input logic head_valid,
    input logic waiting,
    input logic [QueueCountWidth-1:0] queue_count,
    input logic inflight,
    input logic window_req,
    input logic [TimeoutWidth-1:0] timeout,

    input logic event_push,
    input logic [PortWidth-1:0] event_port,
    input time_t event_time,
    input logic event_flush,
    input logic [Ports-1:0] event_full,
    input logic round_push,
    input types_t round_types,
    input time_t round_deadline,
    input logic round_flush,
    input types_t round_room,
    input time_t time_now,

    input logic cond_valid,
    input logic cond_ready,
    input logic cond_consume,
    input logic cond_group,
    input qubit_t cond_operand,
    input frame_sel_e cond_frame,
    input logic frame_clear,

    input logic late,
    input logic error,
    input logic done,

    input logic [UpperWidth-1:0] upper,
    input logic [UpperWidth-1:0] upper_plus,
    input logic [UpperWidth-1:0] upper_minus
);

  localparam int unsigned WaitCountWidth = TimeoutWidth + 1;

  logic running;
  logic [WaitCountWidth-1:0] waited_q;
  time_t event_ahead;
  time_t round_ahead;

  assign running = state == StateRunning;
  assign event_ahead = event_time - time_now;
  assign round_ahead = round_deadline - time_now;

  // cycles of the current wait before this one
  always_ff @(posedge clk) begin
    if (!rst_n || !waiting || issue || halt_error || stop) begin
      waited_q <= '0;
    end else begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // states
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {StateStopped, StateRunning, StateDraining})
  else $error("state %0d", state);

  a_start_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == StateStopped)
  else $error("start outside the stopped state");

  a_start_runs :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> running && timer == '0)
  else $error("start did not leave the core running at timer 0");

  a_stopped_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StateStopped && !start |=> state == StateStopped)
  else $error("core left the stopped state without a start");

  a_draining_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StateDraining |=> state != StateRunning)
  else $error("draining core went back to running");

  a_draining_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StateRunning && !halt_program |=> state != StateDraining)
  else $error("draining without a HALT");

  a_error_stops :
  assert property (@(posedge clk) disable iff (!rst_n) halt_error || stop |=> state == StateStopped)
  else $error("error halt or stop did not stop the core");

  a_halt_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt_error || halt_program || stop |=> halt_time == $past(
      timer
  ))
  else $error("halt time is not the timer of the halt");

  a_pc_held :
  assert property (@(posedge clk) disable iff (!rst_n) state == StateStopped && !start |=> $stable(
      pc
  ))
  else $error("pc moved while stopped");

  // timer
  a_timer_counts :
  assert property (@(posedge clk) disable iff (!rst_n) state != StateStopped |=> timer == $past(
      timer
  ) + 1'b1)
  else $error("timer did not count while running or draining");

  a_timer_holds :
  assert property (@(posedge clk) disable iff (!rst_n) state == StateStopped && !start |=> $stable(
      timer
  ))
  else $error("timer moved while stopped");

  // issue
  a_issue_running :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> running && head_valid && !stop)
  else $error("issue outside the running state");

  a_one_effect :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {event_push, round_push, cond_consume, frame_clear}
  ))
  else $error("two instructions took effect in one cycle");

  a_issue_or_halt :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {issue, halt_error, halt_program, stop && state != StateDraining}
  ))
  else $error("issue and halt in one cycle");

  a_taken_bubbles :
  assert property (@(posedge clk) disable iff (!rst_n) redirect |=> !issue ##1 !issue)
  else $error("instruction issued within two cycles of a taken jump");

  a_taken_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      redirect ##1 (running && !stop) [* 2] |=> head_valid || !running)
  else $error("jump target not ready three cycles after the jump");

  a_straight_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !redirect |=> head_valid || !running)
  else $error("bubble in straight-line code");

  a_first_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !window_req ##1 (running && !stop) |=> head_valid || !running)
  else $error("first instruction not ready two cycles after the start");

  // instruction queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(queue_count) + 32'(inflight) <= QueueDepth)
  else $error("instruction queue overflow, %0d held and %0d in flight", queue_count, inflight);

  a_queue_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (queue_count != '0))
  else $error("head valid disagrees with the queue count");

  a_window_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) window_req |-> state == StateStopped)
  else $error("program window request while the core runs");

  // events and rounds
  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> !event_full[event_port])
  else $error("event pushed to full port %0d", event_port);

  a_event_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_push |-> event_ahead >= time_t'(Lead) && event_ahead <= time_t'(Horizon))
  else $error("event pushed %0d cycles ahead of the timer", event_ahead);

  a_round_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_push |-> round_types != '0 && (round_types & ~round_room) == '0)
  else $error("ROUND pushed to a full pending list");

  a_round_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_push |-> round_ahead >= time_t'(Lead) && round_ahead <= time_t'(Horizon))
  else $error("ROUND pushed with its deadline %0d cycles ahead", round_ahead);

  a_flush_cause :
  assert property (@(posedge clk) disable iff (!rst_n) event_flush == (halt_error || stop))
  else $error("flush apart from an error halt or a stop");

  a_flush_both :
  assert property (@(posedge clk) disable iff (!rst_n) event_flush == round_flush)
  else $error("event and ROUND flushes differ");

  // conditions
  a_consume_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cond_consume |-> cond_valid && cond_ready)
  else $error("consume without a ready condition");

  a_condition_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cond_valid && !issue && !halt_error && !stop |=>
      cond_valid && $stable(
      {cond_group, cond_operand, cond_frame}
  ))
  else $error("condition changed during its wait");

  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) waiting && timeout != '0 && $stable(
      timeout
  ) |-> waited_q <= WaitCountWidth'(timeout))
  else $error("wait of %0d cycles past the timeout %0d", waited_q, timeout);

  // timer distance
  a_upper_plus :
  assert property (@(posedge clk) disable iff (!rst_n) upper_plus == upper + 1'b1)
  else $error("upper neighbour %0h of the distance is not %0h plus one", upper_plus, upper);

  a_upper_minus :
  assert property (@(posedge clk) disable iff (!rst_n) upper_minus == upper - 1'b1)
  else $error("lower neighbour %0h of the distance is not %0h minus one", upper_minus, upper);

  // counter events
  a_late_error :
  assert property (@(posedge clk) disable iff (!rst_n) late |-> error)
  else $error("late halt not counted as an error");

  a_error_halt :
  assert property (@(posedge clk) disable iff (!rst_n) error == halt_error)
  else $error("error count apart from an error halt");

  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> state == StateStopped && $past(
      state != StateStopped
  ))
  else $error("done outside the end of a drain");

endmodule
