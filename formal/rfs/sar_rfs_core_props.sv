module sar_rfs_core_props
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input core_state_e state,
    input logic issue,
    input logic halt_error,
    input logic halt_program,
    input cause_e halt_cause,
    input logic waiting,
    input logic stop,
    input logic [TimeoutWidth-1:0] timeout,

    input logic event_push,
    input logic round_push,
    input logic cond_consume,
    input logic frame_clear
);

  // cycles of the current wait before this one
  logic [TimeoutWidth-1:0] waited_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting || issue || halt_error || halt_program || stop) begin
      waited_q <= '0;
    end else if (!(&waited_q)) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  logic timeout_halt;
  logic due;
  logic stopped;
  logic effect;

  assign timeout_halt = halt_error && halt_cause == CauseTimeout;
  assign due = waiting && timeout != '0 && waited_q >= timeout;
  assign stopped = state == StateStopped;
  assign effect = event_push || round_push || cond_consume || frame_clear;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_wait_ends :
  assert property (due |-> timeout_halt || stop)
  else $error("wait of %0d cycles not ended by the timeout %0d", waited_q, timeout);

  a_timeout_due :
  assert property (timeout_halt |-> due)
  else $error("timeout halt after %0d cycles with TIMEOUT %0d", waited_q, timeout);

  a_stopped_quiet :
  assert property (stopped |-> !issue && !effect && !halt_error && !halt_program)
  else $error("issue, effect or halt while STOPPED");

  a_effect_issued :
  assert property (effect |-> issue)
  else $error("instruction effect without an issue");

endmodule
