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

  // one-hot ring entry of a window round, the one-hot base turned by the round
  function automatic logic [RingRounds-1:0] ring_pick(ring_ptr_t base,
                                                      logic [RoundWidth-1:0] round);
    logic [RingRounds-1:0] pick;
    pick = RingRounds'(1) << base;
    for (int unsigned k = 0; k < RoundWidth; k++) begin
      if (round[k]) begin
        pick = (pick << (2 ** k)) | (pick >> (RingRounds - 2 ** k));
      end
    end
    return pick;
  endfunction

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
  logic                               restart_q;
  logic         [RoundIndexWidth-1:0] expected_q;
  logic         [RoundIndexWidth-1:0] expected_plus_q;
  logic                               expected_step_q;
  logic         [RoundIndexWidth-1:0] expected;
  logic         [RoundIndexWidth-1:0] expected_next;
  row_t                               prev_q;
  logic         [     RoundWidth-1:0] pos_q;
  logic         [RoundIndexWidth-1:0] first_q;
  logic                               first_step_q;
  logic         [RoundIndexWidth-1:0] first;
  ring_ptr_t                          base_q;

  logic                               declare_full;
  logic                               declare_continue;
  logic                               declare_start;
  window_t                            continue_desc;
  window_t                            start_desc;
  window_t                            closing_desc;
  window_t                            tail_desc;

  // ring
  row_t                               ring_q           [RingRounds];
  ring_ptr_t                          write_q;
  logic         [      RingWidth-1:0] rounds_q;
  logic                               rounds_step_q;
  logic         [      RingWidth-1:0] rounds;
  logic         [      RingWidth-1:0] rounds_kept;
  logic         [     RoundWidth-1:0] freed;
  logic                               ring_full_next;

  // window queue
  window_t                            queue_q          [QueueSlots];
  queue_count_t                       queued_q;
  queue_count_t                       queued_kept;
  queue_count_t                       queued_next;
  logic                               queue_full_next;
  logic                               push_first;
  logic                               push_second;
  logic                               full_q;

  // detection rows
  ring_ptr_t                          started_base_q;
  row_t                               started_carry_q;
  row_t                               carry_q;
  logic                               read_q;
  logic                               read_carry_q;
  logic         [     RingRounds-1:0] pick_q;
  row_t                               started_row;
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
  assign index_expected = restart_q ? beat_index == RoundIndexWidth'(1'b1) :
      expected_step_q ? beat_index == expected_plus_q : beat_index == expected_q;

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
        first: first,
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
        first: first,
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

  // The beat decision waits for the stream inputs, so it only sets flags for the expected index
  // and the first round of the window, which the next cycle applies: a started run, a continued
  // run and a full window. The expected index is also kept plus one, so that the beat's index is
  // compared with registers and the flags select among the results.
  assign expected = restart_q ? RoundIndexWidth'(1'b1) :
      expected_step_q ? expected_plus_q : expected_q;
  assign expected_next = restart_q ? RoundIndexWidth'(2'd2) :
      expected_step_q ? expected_plus_q + 1'b1 : expected_plus_q;
  assign first = restart_q ? '0 : first_step_q ? first_q + WindowStride : first_q;

  // run state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RunResync;
      restart_q <= 1'b0;
      expected_q <= '0;
      expected_plus_q <= RoundIndexWidth'(1'b1);
      expected_step_q <= 1'b0;
      pos_q <= '0;
      first_q <= '0;
      first_step_q <= 1'b0;
      base_q <= '0;
    end else begin
      state_q <= state_d;
      restart_q <= start_run;
      expected_q <= expected;
      expected_plus_q <= expected_next;
      expected_step_q <= continue_run;
      first_q <= first;
      first_step_q <= declare_full;
      if (start_run) begin
        pos_q  <= RoundWidth'(1);
        base_q <= write_q;
      end else if (declare_full) begin
        pos_q  <= OverlapRound;
        base_q <= ring_add(base_q, RingWidth'(CommitRounds));
      end else if (continue_run) begin
        pos_q <= pos_q + 1'b1;
      end
    end
  end

  // The entry after the newest round is free whenever the ring is not full, so it is written in
  // every such cycle and only a stored round moves the write entry on. This keeps the beat's
  // handshake and decision off the enables of the ring, and the handshake off its data too.
  always_ff @(posedge clk) begin
    if (!full_q) begin
      ring_q[write_q] <= (state_q == RunOpen && index_expected) ? beat_meas ^ prev_q : beat_meas;
    end
  end

  // the previous measurement matters only while the run goes on
  always_ff @(posedge clk) begin
    if (take) begin
      prev_q <= beat_meas;
    end
  end

  // ring occupancy; a stored round is counted in the next cycle, as the pending step
  assign rounds = rounds_q + RingWidth'(rounds_step_q);
  assign freed = free.valid ? free.count : '0;
  assign rounds_kept = rounds - RingWidth'(freed);
  assign ring_full_next = store ? rounds_kept == RingWidth'(RingRounds - 1) :
      rounds_kept == RingWidth'(RingRounds);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
      rounds_q <= '0;
      rounds_step_q <= 1'b0;
    end else begin
      if (store) begin
        write_q <= ring_add(write_q, RingWidth'(1));
      end
      rounds_q <= rounds_kept;
      rounds_step_q <= store;
    end
  end

  // window queue, head in entry 0
  assign push_first  = close_run || declare_continue || declare_start;
  assign push_second = close_run && declare_start;
  assign queued_kept = queued_q - queue_count_t'(win.start);

  // the declarations of the beat select among counts formed ahead of them
  always_comb begin
    if (push_second) begin
      queued_next = queued_kept + queue_count_t'(2);
      queue_full_next = queued_kept >= queue_count_t'(QueueDepth - 2);
    end else if (push_first) begin
      queued_next = queued_kept + queue_count_t'(1);
      queue_full_next = queued_kept >= queue_count_t'(QueueDepth - 1);
    end else begin
      queued_next = queued_kept;
      queue_full_next = queued_kept >= queue_count_t'(QueueDepth);
    end
  end

  for (genvar i = 0; i < QueueSlots; i++) begin : g_queue
    window_t next;
    window_t kept;
    window_t moved;

    if (i + 1 < QueueSlots) begin : g_shift
      assign next = queue_q[i+1];
    end else begin : g_last
      assign next = queue_q[i];
    end

    // The two slots behind the tail are free, so they are written in every cycle and the count
    // alone tells what was declared. A closing record takes the first of them, ahead of the final
    // window of the run that the same beat starts. The slot's next value is formed both for a
    // start and for none, and the start, which comes late in the cycle, picks one.
    always_comb begin
      if (queued_q == queue_count_t'(i)) begin
        kept = tail_desc;
      end else if (queued_q + 1'b1 == queue_count_t'(i)) begin
        kept = start_desc;
      end else begin
        kept = queue_q[i];
      end
      if (queued_q == queue_count_t'(i + 1)) begin
        moved = tail_desc;
      end else if (queued_q == queue_count_t'(i)) begin
        moved = start_desc;
      end else begin
        moved = next;
      end
    end

    always_ff @(posedge clk) begin
      queue_q[i] <= win.start ? moved : kept;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
      full_q   <= 1'b0;
    end else begin
      queued_q <= queued_next;
      full_q   <= ring_full_next || queue_full_next;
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

  // Detection rows. The request comes two cycles ahead of the bits and never in a start cycle,
  // so the entry is picked from the started window's base and the requested round in the first
  // cycle and the ring is read through the registered pick in the second.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= det.req;
    end
  end

  always_ff @(posedge clk) begin
    if (det.req) begin
      pick_q <= ring_pick(started_base_q, det.round);
      read_carry_q <= det.round == '0;
    end
  end

  always_comb begin
    started_row = '0;
    for (int unsigned i = 0; i < RingRounds; i++) begin
      started_row |= pick_q[i] ? ring_q[i] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      det_bits_q <= started_row ^ (read_carry_q ? started_carry_q : '0);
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
  assign evt.rounds = rounds;
  assign evt.queued = 3'(queued_q);

  // reserved beat fields are ignored
  logic unused;
  assign unused = ^{
      s_axis_tdata[BeatFinalBit-1:Lanes], s_axis_tdata[BeatIndexLsb-1:BeatFinalBit+1]
  };

endmodule
