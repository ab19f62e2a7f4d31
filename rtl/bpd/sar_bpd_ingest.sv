module sar_bpd_ingest
  import sar_bpd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [BeatWidth-1:0] s_axis_tdata,

    sar_bpd_win_if.ingest  win,
    sar_bpd_det_if.ingest  det,
    sar_bpd_free_if.ingest free,
    sar_bpd_evt_if.ingest  evt
);

  // One slot above the queue depth: a round-0 beat with the final-round flag that breaks a run
  // declares the closing record and a final window in the same cycle, even with 3 queued.
  localparam int unsigned QueueSlots = QueueDepth + 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueSlots + 1);
  localparam logic [RoundWidth-1:0] LastWindowRound = RoundWidth'(WindowRounds - 1);
  localparam logic [RoundWidth-1:0] FullRounds = RoundWidth'(WindowRounds);
  localparam logic [RoundWidth-1:0] OverlapRound = RoundWidth'(WindowRounds - CommitRounds);
  localparam logic [RoundIndexWidth-1:0] WindowStride = CommitRounds;

  typedef logic [RingWidth-1:0] ring_ptr_t;
  typedef logic [Lanes-1:0] row_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;

  typedef enum logic [1:0] {
    RunResync = 2'd0,
    RunIdle   = 2'd1,
    RunOpen   = 2'd2
  } run_state_e;

  function automatic ring_ptr_t ring_add(ring_ptr_t entry, logic [RingWidth-1:0] offset);
    logic [RingWidth:0] sum;
    sum = {1'b0, entry} + {1'b0, offset};
    if (sum >= (RingWidth + 1)'(RingRounds)) begin
      sum = sum - (RingWidth + 1)'(RingRounds);
    end
    return sum[RingWidth-1:0];
  endfunction

  // beat fields
  logic                               take;
  row_t                               beat_meas;
  logic                               beat_final;
  logic         [RoundIndexWidth-1:0] beat_index;
  logic                               index_zero;
  logic                               index_expected;

  // beat decision
  logic                               start_run;
  logic                               continue_run;
  logic                               seq_error;
  logic                               close_run;
  logic                               store;
  run_state_e                         state_d;

  // run state
  run_state_e                         state_q;
  logic         [RoundIndexWidth-1:0] expected_q;
  row_t                               prev_q;
  logic         [     RoundWidth-1:0] pos_q;
  logic         [RoundIndexWidth-1:0] first_q;
  ring_ptr_t                          base_q;

  logic                               declare_full;
  logic                               declare_continue;
  logic                               declare_start;
  window_t                            continue_desc;
  window_t                            start_desc;
  window_t                            closing_desc;
  window_t                            tail_desc;

  // ring
  row_t                               ring_q           [  RingRounds];
  ring_ptr_t                          write_q;
  logic         [      RingWidth-1:0] rounds_q;
  logic         [      RingWidth-1:0] rounds_kept;
  logic         [     RoundWidth-1:0] freed;
  logic                               ring_full_next;

  // window queue
  window_t                            queue_q          [  QueueSlots];
  queue_count_t                       queued_q;
  queue_count_t                       queued_kept;
  queue_count_t                       queued_next;
  logic                               push_first;
  logic                               push_second;
  logic                               full_q;

  // detection rows
  ring_ptr_t                          started_base_q;
  row_t                               started_carry_q;
  row_t                               carry_q;
  ring_ptr_t                          det_base;
  row_t                               det_carry;
  ring_ptr_t                          det_entry;
  row_t                               ring_read        [2**RingWidth];
  row_t                               det_bits_q;

  logic         [     StampWidth-1:0] now_q;
  logic                               beat_q;
  logic                               seq_error_q;

  // port
  assign s_axis_tready = rst_n && !full_q;
  assign take = s_axis_tvalid && s_axis_tready;

  assign beat_meas = s_axis_tdata[Lanes-1:0];
  assign beat_final = s_axis_tdata[BeatFinalBit];
  assign beat_index = s_axis_tdata[BeatIndexLsb+:RoundIndexWidth];
  assign index_zero = beat_index == '0;
  assign index_expected = beat_index == expected_q;

  // beat decision
  always_comb begin
    start_run = 1'b0;
    continue_run = 1'b0;
    seq_error = 1'b0;
    close_run = 1'b0;
    if (take) begin
      unique case (state_q)
        RunOpen: begin
          continue_run = index_expected;
          close_run = !index_expected;
          seq_error = !index_expected;
          start_run = !index_expected && index_zero;
        end
        RunIdle: begin
          start_run = index_zero;
          seq_error = !index_zero;
        end
        default: begin
          start_run = index_zero;
        end
      endcase
    end
  end

  assign store = start_run || continue_run;

  // the final-round flag of a breaking beat does not end the resync that it starts
  always_comb begin
    state_d = state_q;
    if (store) begin
      state_d = beat_final ? RunIdle : RunOpen;
    end else if (take) begin
      state_d = (state_q == RunResync && beat_final) ? RunIdle : RunResync;
    end
  end

  // window declarations
  assign declare_full = continue_run && !beat_final && pos_q == LastWindowRound;
  assign declare_continue = continue_run && (beat_final || pos_q == LastWindowRound);
  assign declare_start = start_run && beat_final;

  always_comb begin
    continue_desc = '{
        closing: 1'b0,
        final_window: beat_final,
        first: first_q,
        rounds: beat_final ? pos_q + 1'b1 : FullRounds,
        base: base_q,
        stamp: now_q
    };
    start_desc = '{
        closing: 1'b0,
        final_window: 1'b1,
        first: '0,
        rounds: RoundWidth'(1),
        base: write_q,
        stamp: now_q
    };
    closing_desc = '{
        closing: 1'b1,
        final_window: 1'b0,
        first: first_q,
        rounds: pos_q,
        base: base_q,
        stamp: now_q
    };
    if (state_q != RunOpen) begin
      tail_desc = start_desc;
    end else if (index_expected) begin
      tail_desc = continue_desc;
    end else begin
      tail_desc = closing_desc;
    end
  end

  // run state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RunResync;
      expected_q <= '0;
      pos_q <= '0;
      first_q <= '0;
      base_q <= '0;
    end else begin
      state_q <= state_d;
      if (start_run) begin
        expected_q <= RoundIndexWidth'(1'b1);
        pos_q <= RoundWidth'(1);
        first_q <= '0;
        base_q <= write_q;
      end else if (continue_run) begin
        expected_q <= expected_q + 1'b1;
        if (declare_full) begin
          pos_q   <= OverlapRound;
          first_q <= first_q + WindowStride;
          base_q  <= ring_add(base_q, RingWidth'(CommitRounds));
        end else begin
          pos_q <= pos_q + 1'b1;
        end
      end
    end
  end

  // The entry after the newest round is free whenever the ring is not full, so it is written in
  // every such cycle and only a stored round moves the write entry on. This keeps the beat's
  // handshake and decision off the enables of the ring.
  always_ff @(posedge clk) begin
    if (!full_q) begin
      ring_q[write_q] <= continue_run ? beat_meas ^ prev_q : beat_meas;
    end
  end

  // the previous measurement matters only while the run goes on
  always_ff @(posedge clk) begin
    if (take) begin
      prev_q <= beat_meas;
    end
  end

  assign freed = free.valid ? free.count : '0;
  assign rounds_kept = rounds_q - RingWidth'(freed);
  assign ring_full_next = store ? rounds_kept == RingWidth'(RingRounds - 1) :
      rounds_kept == RingWidth'(RingRounds);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q  <= '0;
      rounds_q <= '0;
    end else begin
      if (store) begin
        write_q <= ring_add(write_q, RingWidth'(1));
      end
      rounds_q <= rounds_kept + RingWidth'(store);
    end
  end

  // window queue, head in entry 0
  assign push_first  = close_run || declare_continue || declare_start;
  assign push_second = close_run && declare_start;
  assign queued_kept = queued_q - queue_count_t'(win.start);
  assign queued_next = queued_kept + queue_count_t'(push_first) + queue_count_t'(push_second);

  for (genvar i = 0; i < QueueSlots; i++) begin : g_queue
    window_t next;
    logic    at_kept;
    logic    after_kept;

    if (i + 1 < QueueSlots) begin : g_shift
      assign next = queue_q[i+1];
    end else begin : g_last
      assign next = queue_q[i];
    end

    // The two slots behind the tail are free, so they are written in every cycle and the count
    // alone tells what was declared. A closing record takes the first of them, ahead of the final
    // window of the run that the same beat starts.
    assign at_kept = queued_kept == queue_count_t'(i);
    assign after_kept = queued_kept + 1'b1 == queue_count_t'(i);

    always_ff @(posedge clk) begin
      if (at_kept) begin
        queue_q[i] <= tail_desc;
      end else if (after_kept) begin
        queue_q[i] <= start_desc;
      end else if (win.start) begin
        queue_q[i] <= next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
      full_q   <= 1'b0;
    end else begin
      queued_q <= queued_next;
      full_q   <= ring_full_next || queued_next >= queue_count_t'(QueueDepth);
    end
  end

  assign win.valid  = queued_q != '0;
  assign win.window = queue_q[0];

  // carry of the last ended window, for the next window to start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else if (free.valid) begin
      carry_q <= free.carry;
    end
  end

  always_ff @(posedge clk) begin
    if (win.start) begin
      started_base_q  <= queue_q[0].base;
      started_carry_q <= carry_q;
    end
  end

  // detection rows; a request in the start cycle already reads the window that starts
  assign det_base  = win.start ? queue_q[0].base : started_base_q;
  assign det_carry = win.start ? carry_q : started_carry_q;
  assign det_entry = ring_add(det_base, RingWidth'(det.round));

  // padded to a power of two, so that every entry number reads a defined row
  always_comb begin
    for (int unsigned i = 0; i < 2 ** RingWidth; i++) begin
      ring_read[i] = (i < RingRounds) ? ring_q[i] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (det.req) begin
      det_bits_q <= ring_read[det_entry] ^ ((det.round == '0) ? det_carry : '0);
    end
  end

  assign det.bits = det_bits_q;

  // cycle counter, also the stamps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  assign free.now = now_q;

  // events and status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
      seq_error_q <= 1'b0;
    end else begin
      beat_q <= take;
      seq_error_q <= seq_error;
    end
  end

  assign evt.beat = beat_q;
  assign evt.seq_error = seq_error_q;
  assign evt.resync = state_q == RunResync;
  assign evt.run = state_q == RunOpen;
  assign evt.rounds = rounds_q;
  assign evt.queued = 3'(queued_q);

  // reserved beat fields are ignored
  logic unused;
  assign unused = ^{
      s_axis_tdata[BeatFinalBit-1:Lanes], s_axis_tdata[BeatIndexLsb-1:BeatFinalBit+1]
  };

endmodule
