module sar_bpd_ingest_props
  import sar_bpd_pkg::*;
#(
    localparam int unsigned QueueSlots = QueueDepth + 1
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
    input logic [     Lanes-1:0] free_carry,

    input logic                 evt_run,
    input logic [RingWidth-1:0] evt_rounds,
    input logic [          2:0] evt_queued
);

  typedef logic [RoundIndexWidth-1:0] index_t;
  typedef logic [Lanes-1:0] row_t;

  function automatic int unsigned committed(window_t window);
    return (window.closing || window.final_window) ? int'(window.rounds) : CommitRounds;
  endfunction

  // beat
  logic   take;
  row_t   meas;
  logic   beat_final;
  index_t index;

  assign take = s_axis_tvalid && s_axis_tready;
  assign meas = s_axis_tdata[Lanes-1:0];
  assign beat_final = s_axis_tdata[BeatFinalBit];
  assign index = s_axis_tdata[BeatIndexLsb+:RoundIndexWidth];

  // runs, the rounds held oldest first and the declared windows, as the specification gives them
  logic open_q;
  index_t expected_q;
  int unsigned pos_q;
  index_t first_q;
  int unsigned base_q;
  row_t prev_q;
  logic [StampWidth-1:0] now_q;

  int unsigned oldest_q;
  int unsigned held_q;
  index_t held_index_q[RingRounds];
  row_t held_bits_q[RingRounds];

  window_t queue_q[QueueSlots+1];
  int unsigned queued_q;

  logic current_valid_q;
  window_t current_q;
  row_t carry_q;
  row_t current_carry_q;

  logic continued;
  logic begun;
  logic stored;
  logic closed;
  int unsigned write;
  int unsigned freed;

  assign continued = take && open_q && index == expected_q;
  assign begun = take && index == '0 && !continued;
  assign stored = continued || begun;
  assign closed = take && open_q && !continued;
  assign write = (oldest_q + held_q) % RingRounds;
  assign freed = free_valid ? int'(free_count) : 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      now_q <= '0;
      oldest_q <= 0;
      held_q <= 0;
      queued_q <= 0;
      current_valid_q <= 1'b0;
      carry_q <= '0;
    end else begin
      int unsigned count;
      window_t declared[2];
      int unsigned declarations;

      now_q <= now_q + 1'b1;

      // windows declared by the beat, a closing record first
      declarations = 0;
      if (closed) begin
        declared[declarations] = '{
            1'b1,
            1'b0,
            first_q,
            RoundWidth'(pos_q),
            RingWidth'(base_q),
            now_q
        };
        declarations++;
      end
      if (continued && (beat_final || pos_q == WindowRounds - 1)) begin
        declared[declarations] = '{
            1'b0,
            beat_final,
            first_q,
            beat_final ? RoundWidth'(pos_q + 1) : RoundWidth'(WindowRounds),
            RingWidth'(base_q),
            now_q
        };
        declarations++;
      end
      if (begun && beat_final) begin
        declared[declarations] = '{1'b0, 1'b1, '0, RoundWidth'(1), RingWidth'(write), now_q};
        declarations++;
      end

      // run state
      if (stored) begin
        open_q <= !beat_final;
      end else if (take) begin
        open_q <= 1'b0;
      end
      if (begun) begin
        expected_q <= index_t'(1);
        pos_q <= 1;
        first_q <= '0;
        base_q <= write;
      end else if (continued) begin
        expected_q <= expected_q + 1'b1;
        if (pos_q == WindowRounds - 1) begin
          pos_q   <= WindowRounds - CommitRounds;
          first_q <= first_q + index_t'(CommitRounds);
          base_q  <= (base_q + CommitRounds) % RingRounds;
        end else begin
          pos_q <= pos_q + 1;
        end
      end
      if (take) begin
        prev_q <= meas;
      end

      // held rounds, freed from the oldest
      count = held_q;
      if (stored && count < RingRounds) begin
        held_index_q[count] <= index;
        held_bits_q[count]  <= continued ? meas ^ prev_q : meas;
      end
      if (freed != 0) begin
        for (int unsigned k = 0; k < RingRounds; k++) begin
          if (k + freed < RingRounds) begin
            held_index_q[k] <= held_index_q[k+freed];
            held_bits_q[k]  <= held_bits_q[k+freed];
          end
        end
        if (stored && count >= freed && count < RingRounds) begin
          held_index_q[count-freed] <= index;
          held_bits_q[count-freed]  <= continued ? meas ^ prev_q : meas;
        end
      end
      held_q   <= held_q + int'(stored) - freed;
      oldest_q <= (oldest_q + freed) % RingRounds;

      // declared windows
      count = queued_q;
      if (win_start && count != 0) begin
        for (int unsigned i = 0; i < QueueSlots; i++) begin
          queue_q[i] <= queue_q[i+1];
        end
        count--;
      end
      for (int unsigned d = 0; d < declarations; d++) begin
        if (count + d <= QueueSlots) begin
          queue_q[count+d] <= declared[d];
        end
      end
      queued_q <= count + declarations;

      // window in progress and the carry it reads
      if (win_start) begin
        current_valid_q <= 1'b1;
        current_q <= queue_q[0];
        current_carry_q <= carry_q;
      end else if (free_valid) begin
        current_valid_q <= 1'b0;
      end
      if (free_valid) begin
        carry_q <= free_carry;
      end
    end
  end

  // detection bits of the window that a request reads; no request comes in a start cycle
  logic reading;
  window_t reading_window;
  row_t reading_carry;
  logic asked;
  row_t answer;
  logic rounds_in_order;

  assign reading = current_valid_q;
  assign reading_window = current_q;
  assign reading_carry = current_carry_q;
  assign asked = reading && det_req && int'(det_round) < int'(reading_window.rounds) &&
      int'(det_round) < held_q;
  assign answer = held_bits_q[RingWidth'(det_round)] ^ ((det_round == '0) ? reading_carry : '0);

  logic head_declared;
  logic free_committed;
  int unsigned current_commit;
  int unsigned head_base;

  assign current_commit = committed(current_q);
  assign head_base = (oldest_q + (current_valid_q ? current_commit : 0)) % RingRounds;
  assign head_declared = win_window.closing == queue_q[0].closing &&
      win_window.final_window == queue_q[0].final_window &&
      win_window.first == queue_q[0].first && win_window.rounds == queue_q[0].rounds &&
      win_window.stamp == queue_q[0].stamp && int'(win_window.base) == head_base;
  assign free_committed = current_valid_q && int'(free_count) == current_commit &&
      int'(free_count) <= held_q;

  always_comb begin
    rounds_in_order = 1'b1;
    for (int unsigned t = 0; t < WindowRounds; t++) begin
      if (t < int'(queue_q[0].rounds) && held_index_q[t] != queue_q[0].first + index_t'(t)) begin
        rounds_in_order = 1'b0;
      end
    end
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_rounds_model :
  assert property (int'(evt_rounds) == held_q && held_q <= RingRounds)
  else $error("ring shows %0d rounds where %0d are held", evt_rounds, held_q);

  a_queued_model :
  assert property (int'(evt_queued) == queued_q && queued_q <= QueueSlots)
  else $error("queue shows %0d windows where %0d are declared", evt_queued, queued_q);

  a_ready_model :
  assert property (s_axis_tready == (held_q != RingRounds && queued_q < QueueDepth))
  else $error("s_axis_tready %b with %0d rounds and %0d windows", s_axis_tready, held_q, queued_q);

  a_run_model :
  assert property (evt_run == open_q)
  else $error("run open %b where the beats give %b", evt_run, open_q);

  a_window_head :
  assert property (win_valid == (queued_q != 0) && (!win_valid || head_declared))
  else $error("queue head %h where %h was declared first", win_window, queue_q[0]);

  a_window_rounds :
  assert property (win_start |-> rounds_in_order)
  else $error("window at round %0d starts on other rounds", queue_q[0].first);

  a_det_bits :
  assert property (asked |-> ##2 det_bits == $past(answer, 2))
  else $error("window round %0d read as %h", $past(det_round, 2), det_bits);

  a_det_start :
  assert property (det_req |-> !win_start)
  else $error("window round %0d requested in a start cycle", det_round);

  a_free_window :
  assert property (free_valid |-> free_committed)
  else $error("%0d rounds freed with %0d held", free_count, held_q);

endmodule
