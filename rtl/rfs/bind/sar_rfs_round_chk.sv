module sar_rfs_round_chk
  import sar_rfs_pkg::*;
#(
    localparam int unsigned PendingCountWidth = $clog2(PendingDepth + 1),
    localparam int unsigned QueueCountWidth   = $clog2(RoundQueueDepth + 1),
    localparam int unsigned CheckCountWidth   = $clog2(Checks + 1),
    localparam int unsigned DataCountWidth    = $clog2(DataQubits + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic   result_valid,
    input qubit_t result_qubit,

    input logic   push,
    input types_t types,
    input logic   start,
    input logic   flush,
    input time_t  timer,
    input types_t room,
    input logic   idle,

    input logic        [         Types-1:0][PendingCountWidth-1:0] pending_count,
    input types_t                                                  head_valid,
    input types_t                                                  head_final,
    input types_t                                                  head_from_data,
    input time_t       [         Types-1:0]                        head_deadline,
    input types_t                                                  close,
    input round_bits_t [         Types-1:0]                        round,
    input round_bits_t [         Types-1:0]                        mask,
    input round_bits_t [         Types-1:0]                        previous,
    input logic        [         Types-1:0][  CheckCountWidth-1:0] check_missing,
    input logic        [         Types-1:0][  RoundIndexWidth-1:0] index,
    input types_t                                                  uncounted,
    input data_bits_t                                              data_mask,
    input logic        [DataCountWidth-1:0]                        data_missing,

    input logic   [Types-1:0][QueueCountWidth-1:0] queue_count,
    input types_t                                  tvalid,
    input types_t                                  tready,
    input logic   [Types-1:0][       SynWidth-1:0] tdata,

    input types_t                    counted,
    input types_t                    overrun,
    input logic                      duplicate,
    input logic   [MissingWidth-1:0] missing,
    input types_t                    rounds,
    input types_t                    counter_overrun
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // pending lists
  a_idle :
  assert property (idle == (pending_count == '0))
  else $error("idle %b with pending counts %p", idle, pending_count);

  a_data_missing :
  assert property (int'(data_missing) == DataQubits - $countones(data_mask))
  else $error("data missing count %0d against the mask", data_missing);

  a_data_lands :
  assert property (result_valid && int'(result_qubit) < DataQubits |=> data_mask[$past(
      int'(result_qubit)
  )])
  else $error("data result did not land in the data mask");

  a_missing_at_close :
  assert property (missing != '0 |-> close != '0)
  else $error("missing counted without a close");

  a_duplicate_result :
  assert property (duplicate |-> result_valid)
  else $error("duplicate without a result");

  a_start_clears_data :
  assert property (start |=> $countones(data_mask) <= 1)
  else $error("data mask not cleared by a start");

  for (genvar t = 0; t < Types; t++) begin : g_type
    localparam int unsigned Base = (t == TypeX) ? XCheckBase : ZCheckBase;

    time_t past_deadline;
    logic  reached;
    logic  complete;
    logic  check_result;

    assign past_deadline = timer - head_deadline[t];
    assign reached = !past_deadline[TimeWidth-1];
    assign complete = head_from_data[t] ? data_mask == '1 : mask[t] == '1;
    assign check_result = result_valid && int'(result_qubit) >= Base &&
        int'(result_qubit) < Base + Checks;

    // past values are kept in registers of their own, because Verilator mixes up $past and
    // $stable inside a generate block with those of another iteration
    logic pending_check_q;
    logic check_check_q;
    logic keep_check_q;
    logic step_check_q;
    logic hold_check_q;
    logic beat_check_q;
    logic queue_check_q;
    logic bypass_check_q;
    logic [PendingCountWidth-1:0] pending_next_q;
    int check_index_q;
    round_bits_t mask_q;
    round_bits_t round_q;
    round_bits_t previous_q;
    logic [RoundIndexWidth-1:0] index_q;
    logic uncounted_q;
    logic [SynWidth-1:0] tdata_q;
    logic [QueueCountWidth-1:0] queue_next_q;
    logic [SynWidth-1:0] beat_next_q;

    always_ff @(posedge clk) begin
      pending_check_q <= rst_n && !flush;
      check_check_q <= rst_n && check_result;
      keep_check_q <= rst_n && close[t] && head_from_data[t] && !start;
      step_check_q <= rst_n && close[t] && !head_final[t] && !start;
      hold_check_q <= rst_n && !close[t] && !start;
      beat_check_q <= rst_n && tvalid[t] && !tready[t];
      queue_check_q <= rst_n;
      bypass_check_q <= rst_n && close[t] &&
          (queue_count[t] == '0 || (int'(queue_count[t]) == 1 && tready[t]));
      pending_next_q <= pending_count[t] - PendingCountWidth'(close[t]) +
          PendingCountWidth'(push && types[t]);
      check_index_q <= int'(result_qubit) - Base;
      mask_q <= mask[t];
      round_q <= round[t];
      previous_q <= previous[t];
      index_q <= index[t];
      uncounted_q <= uncounted[t];
      tdata_q <= tdata[t];
      queue_next_q <= queue_count[t] + QueueCountWidth'(close[t] && !overrun[t]) -
          QueueCountWidth'(tvalid[t] && tready[t]);
      beat_next_q <= {index[t], (SynIndexLsb - SynFinalBit - 1)'(0), head_final[t], round[t]};
    end

    // no overflow or underflow of the pending list
    a_push_room :
    assert property (push && types[t] && !flush |-> room[t])
    else $error("type %0d: ROUND pushed into a full pending list", t);

    a_pending_bound :
    assert property (int'(pending_count[t]) <= PendingDepth)
    else $error("type %0d: %0d pending", t, pending_count[t]);

    a_room :
    assert property (room[t] == (int'(pending_count[t]) < PendingDepth))
    else $error("type %0d: room %b with %0d pending", t, room[t], pending_count[t]);

    a_head :
    assert property (head_valid[t] == (pending_count[t] != '0))
    else $error("type %0d: head valid disagrees with the count", t);

    a_pending_count :
    assert property (pending_check_q |-> pending_count[t] == pending_next_q)
    else $error("type %0d: pending count moved wrongly", t);

    a_flush :
    assert property (flush |=> pending_count[t] == '0)
    else $error("type %0d: pending list not empty after a flush", t);

    // close exactly on completion or deadline of the oldest pending ROUND
    a_close_head :
    assert property (close[t] |-> head_valid[t] && (complete || reached))
    else $error("type %0d: close with nothing due", t);

    a_close_due :
    assert property (head_valid[t] && (complete || reached) |-> close[t])
    else $error("type %0d: due round did not close", t);

    a_missing_count :
    assert property (int'(check_missing[t]) == Checks - $countones(mask[t]))
    else $error("type %0d: missing count %0d against the mask", t, check_missing[t]);

    a_check_lands :
    assert property (check_check_q |-> mask[t][check_index_q])
    else $error("type %0d: check result did not land in the open round", t);

    a_check_clear :
    assert property (close[t] && !head_from_data[t] && !result_valid |=> mask[t] == '0)
    else $error("type %0d: received mask not cleared at a close", t);

    a_data_keeps_mask :
    assert property (keep_check_q |-> (mask[t] & mask_q) == mask_q)
    else $error("type %0d: round from data changed the received mask", t);

    // run state
    a_start_run :
    assert property (start |=> index[t] == '0 && previous[t] == '0 && !uncounted[t] && $countones(
        mask[t]
    ) <= 1)
    else $error("type %0d: start left run state", t);

    a_final_run :
    assert property (close[t] && head_final[t] |=> index[t] == '0 && previous[t] == '0 &&
                     !uncounted[t])
    else $error("type %0d: final round did not end the run", t);

    a_index_step :
    assert property (step_check_q |-> index[t] == index_q + 1'b1 && previous[t] == round_q)
    else $error("type %0d: index or previous round not advanced", t);

    a_index_hold :
    assert property (hold_check_q |->
        index[t] == index_q && previous[t] == previous_q && uncounted[t] == uncounted_q)
    else $error("type %0d: run state moved without a close", t);

    a_uncounted_set :
    assert property (overrun[t] && !head_final[t] && !start |=> uncounted[t])
    else $error("type %0d: drop did not set the uncounted flag", t);

    // queue and master
    a_queue_bound :
    assert property (int'(queue_count[t]) <= RoundQueueDepth)
    else $error("type %0d: queue holds %0d", t, queue_count[t]);

    a_tvalid :
    assert property (tvalid[t] == (queue_count[t] != '0))
    else $error("type %0d: tvalid %b with %0d held", t, tvalid[t], queue_count[t]);

    a_beat_stable :
    assert property (beat_check_q |-> tvalid[t] && tdata[t] == tdata_q)
    else $error("type %0d: round beat changed before it was taken", t);

    a_reserved :
    assert property (tvalid[t] |-> tdata[t][SynIndexLsb-1:SynFinalBit+1] == '0)
    else $error("type %0d: reserved beat bits set", t);

    a_queue_count :
    assert property (queue_check_q |-> queue_count[t] == queue_next_q)
    else $error("type %0d: queue count moved wrongly", t);

    a_drop :
    assert property (overrun[t] == (close[t] && int'(queue_count[t]) == RoundQueueDepth))
    else $error("type %0d: drop %b with %0d held", t, overrun[t], queue_count[t]);

    a_bypass :
    assert property (bypass_check_q |-> tvalid[t] && tdata[t] == beat_next_q)
    else $error("type %0d: closed round not on the master in the next cycle", t);

    // sent accounting and counter events
    a_counted :
    assert property (counted[t] == (close[t] && !overrun[t] && !uncounted[t]))
    else $error("type %0d: counted %b wrongly", t, counted[t]);

    a_counter_overrun :
    assert property (counter_overrun[t] == overrun[t])
    else $error("type %0d: overrun counter event differs from the drop", t);

    a_rounds :
    assert property (rounds[t] == (tvalid[t] && tready[t]))
    else $error("type %0d: rounds counter event differs from the beat taken", t);
  end

endmodule
