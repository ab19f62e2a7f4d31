module sar_bpd_ingest_chk
  import sar_bpd_pkg::*;
#(
    localparam int unsigned QueueSlots = QueueDepth + 1,
    localparam int unsigned QueueCountWidth = $clog2(QueueSlots + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                 s_axis_tvalid,
    input logic                 s_axis_tready,
    input logic [BeatWidth-1:0] s_axis_tdata,

    input logic    win_valid,
    input window_t win_window,
    input logic    win_start,

    input logic                  det_req,
    input logic [RoundWidth-1:0] det_round,
    input logic [     Lanes-1:0] det_bits,

    input logic                  free_valid,
    input logic [RoundWidth-1:0] free_count,
    input logic [StampWidth-1:0] free_now,

    input logic                 evt_beat,
    input logic                 evt_seq_error,
    input logic                 evt_resync,
    input logic                 evt_run,
    input logic [RingWidth-1:0] evt_rounds,
    input logic [          2:0] evt_queued,

    input logic                       store,
    input logic                       start_run,
    input logic                       close_run,
    input logic                       seq_error,
    input logic                       push_first,
    input logic                       push_second,
    input logic                       declare_start,
    input logic [      RingWidth-1:0] write_entry,
    input logic [      RingWidth-1:0] rounds,
    input logic [QueueCountWidth-1:0] queued,

    input logic [RoundIndexWidth-1:0] expected,
    input logic [RoundIndexWidth-1:0] expected_next
);

  default clocking @(posedge clk);
  endclocking

  // Attempts start from the second edge after reset, because at the edge that releases rst_n the
  // sampled values still belong to reset.
  logic released_q;

  always_ff @(posedge clk) begin
    released_q <= rst_n;
  end

  default disable iff (!rst_n || !released_q);

  logic take;
  logic beat_final;
  logic [RoundWidth-1:0] freed;

  assign take = s_axis_tvalid && s_axis_tready;
  assign beat_final = s_axis_tdata[BeatFinalBit];
  assign freed = free_valid ? free_count : '0;

  // AXI4-Stream slave
  a_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  a_ready_after_reset :
  assert property (disable iff (1'b0) $rose(rst_n) |-> s_axis_tready)
  else $error("s_axis_tready low in the first cycle after reset");

  a_reset_empty :
  assert property (disable iff (1'b0) $rose(rst_n) |-> rounds == '0 && queued == '0 && evt_resync)
  else $error("reset left %0d rounds and %0d windows, resync %b", rounds, queued, evt_resync);

  a_valid_held :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(s_axis_tdata))
  else $error("beat withdrawn or changed before it was taken");

  a_ready_exact :
  assert property (s_axis_tready == (rounds < RingWidth'(RingRounds) &&
                                     queued < QueueCountWidth'(QueueDepth)))
  else $error("s_axis_tready %b with %0d rounds and %0d windows", s_axis_tready, rounds, queued);

  // ring occupancy
  a_rounds_bound :
  assert property (rounds <= RingWidth'(RingRounds))
  else $error("ring holds %0d rounds", rounds);

  a_rounds_step :
  assert property (1'b1 |=> rounds == $past(rounds + RingWidth'(store) - RingWidth'(freed)))
  else $error("ring count %0d does not follow its stores and frees", rounds);

  a_free_held :
  assert property (free_valid |-> free_count != '0 && RingWidth'(free_count) <= rounds)
  else $error("%0d rounds freed with %0d held", free_count, rounds);

  a_store_taken :
  assert property (store |-> take)
  else $error("round stored without a beat");

  a_store_room :
  assert property (store |-> rounds < RingWidth'(RingRounds))
  else $error("round stored into a full ring");

  // Every stored round is freed once, from the oldest end: each entry is marked while it holds a
  // round, and the store and the frees are checked against the marks.
  logic [RingRounds-1:0] held_q;
  logic [RingWidth-1:0] oldest_q;
  logic [RingRounds-1:0] freeing;
  logic [RingWidth:0] oldest_sum;

  always_comb begin
    freeing = '0;
    for (int k = 0; k < RingRounds; k++) begin
      if (k < int'(freed)) begin
        freeing[(int'(oldest_q)+k)%RingRounds] = 1'b1;
      end
    end
    oldest_sum = (RingWidth + 1)'(oldest_q) + (RingWidth + 1)'(freed);
    if (oldest_sum >= (RingWidth + 1)'(RingRounds)) begin
      oldest_sum = oldest_sum - (RingWidth + 1)'(RingRounds);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q   <= '0;
      oldest_q <= '0;
    end else begin
      held_q   <= (held_q & ~freeing) | (store ? (RingRounds'(1) << write_entry) : '0);
      oldest_q <= oldest_sum[RingWidth-1:0];
    end
  end

  a_store_free_entry :
  assert property (store |-> !held_q[write_entry])
  else $error("round stored over held ring entry %0d", write_entry);

  a_free_stored :
  assert property ((freeing & ~held_q) == '0)
  else $error("ring entries %h freed without a round", freeing & ~held_q);

  a_held_count :
  assert property ($countones(held_q) == int'(rounds))
  else $error("%0d entries held against a count of %0d", $countones(held_q), rounds);

  a_write_entry :
  assert property (int'(write_entry) == (int'(oldest_q) + int'(rounds)) % RingRounds)
  else $error("write entry %0d, oldest %0d, %0d rounds", write_entry, oldest_q, rounds);

  // window queue
  a_queue_bound :
  assert property (queued <= QueueCountWidth'(QueueSlots))
  else $error("window queue holds %0d", queued);

  a_queue_spare :
  assert property (queued == QueueCountWidth'(QueueSlots) |-> $past(
      push_second || queued == QueueCountWidth'(QueueSlots)
  ))
  else $error("spare queue slot used without a double declaration");

  a_queue_step :
  assert property (1'b1 |=> queued == $past(
      queued + QueueCountWidth'(push_first) + QueueCountWidth'(push_second) -
          QueueCountWidth'(win_start)
  ))
  else $error("queue count %0d does not follow its pushes and starts", queued);

  a_push_on_beat :
  assert property (push_first |-> take)
  else $error("window declared without a beat");

  a_push_second :
  assert property (push_second |-> push_first && close_run && declare_start)
  else $error("second declaration without a closing record and a final window 0");

  a_win_valid :
  assert property (win_valid == (queued != '0))
  else $error("win.valid %b with %0d queued", win_valid, queued);

  a_declared_next_cycle :
  assert property (push_first |=> win_valid)
  else $error("declared window not offered in the next cycle");

  a_start_valid :
  assert property (win_start |-> win_valid)
  else $error("start without a declared window");

  a_head_stable :
  assert property (win_valid && !win_start |=> win_valid && $stable(win_window))
  else $error("queue head changed before it started");

  a_head_legal :
  assert property (win_valid |-> win_window.rounds != '0 &&
                   win_window.rounds <= RoundWidth'(WindowRounds) &&
                   win_window.base < RingWidth'(RingRounds) &&
                   win_window.first % CommitRounds == 0)
  else $error("queue head with %0d rounds at %0d", win_window.rounds, win_window.first);

  a_head_full :
  assert property (win_valid && !win_window.closing && !win_window.final_window |->
                   win_window.rounds == RoundWidth'(WindowRounds))
  else $error("window that is not final holds %0d rounds", win_window.rounds);

  a_head_closing :
  assert property (win_valid && win_window.closing |-> !win_window.final_window &&
                   win_window.rounds < RoundWidth'(WindowRounds) &&
                   (win_window.first == '0 || win_window.rounds >= RoundWidth'(CommitRounds)))
  else $error("closing record of %0d rounds at %0d", win_window.rounds, win_window.first);

  a_head_final :
  assert property (win_valid && win_window.final_window && win_window.first != '0 |->
                   win_window.rounds > RoundWidth'(CommitRounds))
  else $error("final window at %0d holds %0d rounds", win_window.first, win_window.rounds);

  // run state
  a_expected_next :
  assert property (expected_next == expected + 1'b1)
  else $error("index after the expected %0d kept as %0d", expected, expected_next);

  a_state_legal :
  assert property (!(evt_resync && evt_run))
  else $error("resync and run at once");

  a_close_open_run :
  assert property (close_run |-> evt_run && seq_error)
  else $error("run closed while none was open");

  a_seq_error_beat :
  assert property (seq_error |-> take && !(store && !start_run))
  else $error("sequence error on a beat that continued the run");

  a_store_opens :
  assert property (store && !beat_final |=> evt_run)
  else $error("stored round left no open run");

  a_final_ends :
  assert property (store && beat_final |=> !evt_run && !evt_resync)
  else $error("final round left the run open");

  a_drop_resyncs :
  assert property (take && !store && !(evt_resync && beat_final) |=> evt_resync)
  else $error("dropped beat did not resync");

  // events are registered once
  a_beat_event :
  assert property (1'b1 |=> evt_beat == $past(take))
  else $error("beat event does not follow the beat");

  a_seq_error_event :
  assert property (1'b1 |=> evt_seq_error == $past(seq_error))
  else $error("sequence error event does not follow the beat");

  a_status :
  assert property (evt_rounds == rounds && 4'(evt_queued) == 4'(queued))
  else $error("status shows %0d rounds and %0d windows", evt_rounds, evt_queued);

  // detection rows
  a_det_round :
  assert property (det_req |-> det_round < RoundWidth'(WindowRounds))
  else $error("detection row %0d requested", det_round);

  a_det_hold :
  assert property (!$past(det_req) |=> $stable(det_bits))
  else $error("detection bits changed without a request two cycles before");

  a_det_start :
  assert property (det_req |-> !win_start)
  else $error("detection row requested in a start cycle");

  // cycle counter
  a_now_step :
  assert property (1'b1 |=> free_now == $past(free_now) + 1'b1)
  else $error("cycle counter skipped to %0d", free_now);

endmodule
