module sar_seq_chk
  import sar_pkg::*;
#(
    parameter int unsigned BUDGET_WIDTH = BudgetWidth,
    parameter int unsigned BUDGET_RESET = BudgetReset,
    parameter int unsigned STAMP_DEPTH = StampDepth,
    localparam int unsigned StampCountWidth = $clog2(STAMP_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic open,
    input logic open_req,
    input logic open_closing,
    input logic window_idle,
    input logic [1:0] queue_count,
    input logic win_ready,
    input logic win_end,
    input logic extract_done,
    input logic seed_idle,
    input logic grow_idle,
    input logic uf_idle,
    input logic graph_idle,
    input logic peel_idle,
    input logic grow_start,
    input logic peel_start,
    input logic commit_req,
    input logic commit_done,
    input logic rec_failed,
    input logic abort,
    input logic clear,
    input logic apply,
    input logic [BudgetWidth-1:0] shadow_budget,
    input logic budget_pending,
    input logic stamp_push,
    input logic stamp_pop,
    input logic rec_taken,
    input logic rec_timed,
    input logic lat_valid,
    input logic [StampCountWidth-1:0] stamp_count
);

  localparam int unsigned AbortIdleCycles = 16;

  logic all_idle;
  assign all_idle = seed_idle && grow_idle && uf_idle && graph_idle && peel_idle;

  logic [BUDGET_WIDTH-1:0] budget_q;
  logic open_q;
  logic started_q;
  int unsigned elapsed_q;

  // the budget of the open window, and the cycles since its budget start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_q <= BUDGET_WIDTH'(BUDGET_RESET);
      open_q <= 1'b0;
      started_q <= 1'b0;
      elapsed_q <= 0;
    end else begin
      if (apply && budget_pending) begin
        budget_q <= shadow_budget[BUDGET_WIDTH-1:0];
      end
      if (open) begin
        open_q <= 1'b1;
      end else if (win_end) begin
        open_q <= 1'b0;
      end
      if (win_end) begin
        started_q <= 1'b0;
        elapsed_q <= 0;
      end else if (started_q) begin
        elapsed_q <= elapsed_q + 1;
      end else if ((open_q || open) && win_ready) begin
        started_q <= 1'b1;
        elapsed_q <= 1;
      end
    end
  end

  a_window_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_end && started_q |-> elapsed_q <= 32'(budget_q))
  else
    $error(
        "window ended %0d cycles after its budget start, budget %0d",
        $sampled(
            elapsed_q
        ),
        $sampled(
            budget_q
        )
    );

  // opening
  a_open_rule :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> $past(
      open_req && window_idle && queue_count < 2'(QueueDepth) && !win_end
  ))
  else $error("window opened without a request, a free record entry or an idle sequencer");

  a_apply_at_open :
  assert property (@(posedge clk) disable iff (!rst_n) apply == open)
  else $error("apply apart from the opening");

  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> !open_q)
  else $error("second window opened");

  // hand-offs only when the units of the previous phase are idle
  a_grow_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) grow_start |-> $past(
      win_ready && extract_done && seed_idle && uf_idle && graph_idle
  ))
  else $error("growth started with seeding not finished");

  a_peel_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) peel_start |-> $past(
      grow_idle && uf_idle && graph_idle
  ))
  else $error("peeling started with growth work in flight");

  a_commit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_req && !rec_failed |-> $past(
      peel_idle && uf_idle && graph_idle
  ))
  else $error("commit requested with peel work in flight");

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> all_idle)
  else $error("clear with work in flight");

  // abort
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> ##[1:AbortIdleCycles] all_idle)
  else $error("units not idle %0d cycles after abort", AbortIdleCycles);

  a_abort_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort && win_ready |-> ##[1:AbortLatency] commit_done)
  else $error("abort of a ready window took more than %0d cycles", AbortLatency);

  // timestamp queue
  a_stamp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_push && !stamp_pop |-> stamp_count < StampCountWidth'(STAMP_DEPTH))
  else $error("timestamp queue overflow");

  // the pop of the record taken in the cycle before is still pending
  a_stamp_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_timed |-> stamp_count > StampCountWidth'(stamp_pop))
  else $error("timed record taken with no timestamp");

  a_stamp_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_pop |-> stamp_count != '0)
  else $error("timestamp popped from an empty queue");

  a_latency_with_take :
  assert property (@(posedge clk) disable iff (!rst_n) lat_valid == (rec_taken && rec_timed))
  else $error("latency sample apart from a timed record");

  a_open_closing_ready :
  assert property (@(posedge clk) disable iff (!rst_n) open_req && open_closing |-> win_ready)
  else $error("closing window not ready");

endmodule
