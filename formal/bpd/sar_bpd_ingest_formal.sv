module sar_bpd_ingest_formal
  import sar_bpd_pkg::*;
#(
    parameter bit GUIDED = 1'b0,
    localparam int unsigned QueueSlots = QueueDepth + 1,
    localparam int unsigned QueueCountWidth = $clog2(QueueSlots + 1)
) (
    input logic clk,

    // free choices of the stream master, the sequencer, the check unit and the commit unit
    input logic                  pick_tvalid,
    input logic [ BeatWidth-1:0] pick_tdata,
    input logic                  pick_start,
    input logic                  pick_free,
    input logic [     Lanes-1:0] pick_carry,
    input logic                  pick_det_req,
    input logic [RoundWidth-1:0] pick_det_round,
    input logic                  pick_watch_round
);

  typedef logic [RingWidth-1:0] ring_ptr_t;
  typedef logic [RoundWidth-1:0] round_t;
  typedef logic [RoundIndexWidth-1:0] index_t;
  typedef logic [Lanes-1:0] row_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;

  localparam round_t LastWindowRound = round_t'(WindowRounds - 1);

  // entry plus offset, both below RingRounds
  function automatic ring_ptr_t ring_step(ring_ptr_t entry, ring_ptr_t offset);
    logic [RingWidth:0] sum;
    sum = {1'b0, entry} + {1'b0, offset};
    if (sum >= (RingWidth + 1)'(RingRounds)) begin
      sum = sum - (RingWidth + 1)'(RingRounds);
    end
    return sum[RingWidth-1:0];
  endfunction

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  sar_bpd_win_if win ();
  sar_bpd_det_if det ();
  sar_bpd_free_if free ();
  sar_bpd_evt_if evt ();

  logic s_axis_tready;

  sar_bpd_ingest u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(pick_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (pick_tdata),
      .win          (win.ingest),
      .det          (det.ingest),
      .free         (free.ingest),
      .evt          (evt.ingest)
  );

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // beat
  logic   take;
  row_t   meas;
  logic   beat_final;
  index_t index;

  assign take = pick_tvalid && s_axis_tready;
  assign meas = pick_tdata[Lanes-1:0];
  assign beat_final = pick_tdata[BeatFinalBit];
  assign index = pick_tdata[BeatIndexLsb+:RoundIndexWidth];

  // a declared window with its window round 0 as an offset from the oldest round held
  typedef struct packed {
    logic                  closing;
    logic                  final_window;
    index_t                first;
    round_t                rounds;
    ring_ptr_t             offset;
    logic [StampWidth-1:0] stamp;
  } declared_t;

  function automatic ring_ptr_t committed(declared_t window);
    return (window.closing || window.final_window) ? ring_ptr_t'(window.rounds) :
        ring_ptr_t'(CommitRounds);
  endfunction

  function automatic logic legal(declared_t window);
    return window.rounds != '0 && window.rounds <= round_t'(WindowRounds) &&
        (window.closing || window.final_window || window.rounds == round_t'(WindowRounds)) &&
        !(window.closing && window.final_window);
  endfunction

  // runs as the specification defines them
  logic open_q;
  index_t expected_q;
  round_t pos_q;
  index_t first_q;
  ring_ptr_t run_offset_q;
  row_t prev_q;
  logic [StampWidth-1:0] now_q;

  logic continued;
  logic begun;
  logic stored;
  logic closed;
  logic completes;
  logic single;
  row_t detection;

  assign continued = take && open_q && index == expected_q;
  assign begun = take && index == '0 && !continued;
  assign stored = continued || begun;
  assign closed = take && open_q && !continued;
  assign completes = continued && (beat_final || pos_q == LastWindowRound);
  assign single = begun && beat_final;
  assign detection = continued ? meas ^ prev_q : meas;

  // ring occupancy, oldest round first
  ring_ptr_t oldest_q;
  ring_ptr_t held_q;
  ring_ptr_t freed;

  assign freed = free.valid ? ring_ptr_t'(free.count) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      now_q  <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (stored) begin
        open_q <= !beat_final;
      end else if (take) begin
        open_q <= 1'b0;
      end
    end
    if (begun) begin
      expected_q <= index_t'(1);
      pos_q <= round_t'(1);
      first_q <= '0;
      run_offset_q <= held_q - freed;
    end else if (continued && pos_q == LastWindowRound) begin
      expected_q <= expected_q + 1'b1;
      pos_q <= round_t'(WindowRounds - CommitRounds);
      first_q <= first_q + index_t'(CommitRounds);
      run_offset_q <= run_offset_q + ring_ptr_t'(CommitRounds) - freed;
    end else begin
      if (continued) begin
        expected_q <= expected_q + 1'b1;
        pos_q <= pos_q + 1'b1;
      end
      run_offset_q <= run_offset_q - freed;
    end
    if (take) begin
      prev_q <= meas;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest_q <= '0;
      held_q   <= '0;
    end else begin
      oldest_q <= ring_step(oldest_q, freed);
      held_q   <= held_q - freed + ring_ptr_t'(stored);
    end
  end

  // windows declared by the beat, a closing record ahead of a final window of one round
  declared_t run_window;
  declared_t single_window;
  declared_t closing_window;
  declared_t first_window;
  logic declared;
  logic declared_twice;

  always_comb begin
    run_window = '{
        closing: 1'b0,
        final_window: beat_final,
        first: first_q,
        rounds: beat_final ? pos_q + 1'b1 : round_t'(WindowRounds),
        offset: run_offset_q,
        stamp: now_q
    };
    single_window = '{
        closing: 1'b0,
        final_window: 1'b1,
        first: '0,
        rounds: round_t'(1),
        offset: held_q,
        stamp: now_q
    };
    closing_window = '{
        closing: 1'b1,
        final_window: 1'b0,
        first: first_q,
        rounds: pos_q,
        offset: run_offset_q,
        stamp: now_q
    };
  end

  assign declared = closed || completes || single;
  assign declared_twice = closed && single;
  assign first_window = closed ? closing_window : completes ? run_window : single_window;

  // declared windows that have not started, oldest first
  queue_count_t queued_q;
  queue_count_t queued_kept;
  declared_t declared_q[QueueSlots];

  assign queued_kept = queued_q - queue_count_t'(win.start);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_kept + queue_count_t'(declared) + queue_count_t'(declared_twice);
    end
    for (int unsigned i = 0; i < QueueSlots; i++) begin
      declared_t entry;

      if (queue_count_t'(i) == queued_kept) begin
        entry = first_window;
      end else if (queue_count_t'(i) == queued_kept + 1'b1) begin
        entry = single_window;
      end else if (win.start && i + 1 < QueueSlots) begin
        entry = declared_q[i+1];
      end else begin
        entry = declared_q[i];
      end
      entry.offset = entry.offset - freed;
      declared_q[i] <= entry;
    end
  end

  function automatic window_t placed(declared_t window, ring_ptr_t oldest);
    window_t result;
    result.closing = window.closing;
    result.final_window = window.final_window;
    result.first = window.first;
    result.rounds = window.rounds;
    result.base = ring_step(oldest, window.offset);
    result.stamp = window.stamp;
    return result;
  endfunction

  // The sequencer starts the head while no window is in progress. The commit unit frees the
  // committed rounds of the started window once, one or more cycles after its start, and hands on
  // a free carry.
  logic current_valid_q;
  declared_t current_q;
  row_t carry_q;
  row_t current_carry_q;
  ring_ptr_t current_commit;

  assign current_commit = committed(current_q);

  assign win.start = rst_n && pick_start && win.valid && !current_valid_q;
  assign free.valid = rst_n && pick_free && current_valid_q;
  assign free.count = round_t'(current_commit);
  assign free.carry = pick_carry;
  assign det.req = pick_det_req && !win.start;
  assign det.round = pick_det_round;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
      carry_q <= '0;
    end else begin
      if (win.start) begin
        current_valid_q <= 1'b1;
      end else if (free.valid) begin
        current_valid_q <= 1'b0;
      end
      if (free.valid) begin
        carry_q <= free.carry;
      end
    end
    if (win.start) begin
      current_q <= declared_q[0];
      current_carry_q <= carry_q;
    end
  end

  // window that a detection request reads; no request comes in a start cycle
  logic reading;
  declared_t reading_window;
  row_t reading_carry;

  assign reading = current_valid_q;
  assign reading_window = current_q;
  assign reading_carry = current_carry_q;

  // watched round, chosen freely among those stored, and the rounds held ahead of it
  logic watch;
  logic leaves;
  logic watched_q;
  index_t watched_index_q;
  row_t watched_bits_q;
  ring_ptr_t ahead_q;
  logic seen_full_q;

  assign watch  = stored && pick_watch_round && !watched_q;
  assign leaves = watched_q && ahead_q < freed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_q <= 1'b0;
    end else if (watch) begin
      watched_q <= 1'b1;
      watched_index_q <= index;
      watched_bits_q <= detection;
      ahead_q <= held_q - freed;
      seen_full_q <= 1'b0;
    end else if (watched_q) begin
      if (leaves) begin
        watched_q <= 1'b0;
      end
      ahead_q <= ahead_q - freed;
      if (held_q == ring_ptr_t'(RingRounds)) begin
        seen_full_q <= 1'b1;
      end
    end
  end

  // a request for the watched round at its window round, answered two cycles later
  logic in_window;
  logic asked;
  logic asked_q;
  logic answered_q;
  row_t answer_q;
  row_t answered_bits_q;

  assign in_window = watched_q && reading && ahead_q < ring_ptr_t'(reading_window.rounds);
  assign asked = in_window && det.req && ring_ptr_t'(det.round) == ahead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_q <= 1'b0;
      answered_q <= 1'b0;
    end else begin
      asked_q <= asked;
      answered_q <= asked_q;
    end
    if (asked) begin
      answer_q <= watched_bits_q ^ ((ahead_q == '0) ? reading_carry : '0);
    end
    if (asked_q) begin
      answered_bits_q <= answer_q;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      f_stored : assert (u_dut.store == stored);
      f_held : assert (evt.rounds == held_q && held_q <= ring_ptr_t'(RingRounds));
      f_queued : assert (evt.queued == 3'(queued_q) && queued_q <= queue_count_t'(QueueSlots));
      f_ready :
      assert (s_axis_tready == (held_q != ring_ptr_t'(RingRounds) &&
                                   queued_q < queue_count_t'(QueueDepth)));
      f_win_valid : assert (win.valid == (queued_q != '0));
      f_window_head : assert (!win.valid || win.window == placed(declared_q[0], oldest_q));
      f_free_held : assert (!free.valid || freed <= held_q);
      f_det_pending :
      assert (!asked_q || (u_dut.read_q &&
                           (u_dut.started_row ^ (u_dut.read_carry_q ? u_dut.started_carry_q : '0)) ==
                           answer_q));
      f_det_watched : assert (!answered_q || det.bits == answered_bits_q);
      f_window_round :
      assert (!in_window || watched_index_q == reading_window.first + index_t'(ahead_q));
      f_freed_in_window : assert (!leaves || ahead_q < ring_ptr_t'(current_q.rounds));
    end
  end

  // invariants
  logic in_run;
  ring_ptr_t tail_next;
  ring_ptr_t run_base;
  ring_ptr_t write_entry;
  ring_ptr_t watched_entry;
  logic current_legal;

  assign in_run = open_q && ahead_q >= run_offset_q && ahead_q < run_offset_q + ring_ptr_t'(pos_q);
  assign tail_next = open_q ? run_offset_q : held_q;
  assign run_base = ring_step(oldest_q, run_offset_q);
  assign write_entry = ring_step(oldest_q, held_q);
  assign watched_entry = ring_step(oldest_q, ahead_q);
  assign current_legal = legal(current_q);

  always_comb begin
    if (rst_n) begin
      f_run_state : assert (evt.run == open_q);
      f_run :
      assert (!open_q || (u_dut.expected == expected_q &&
                          u_dut.expected_next == expected_q + 1'b1 && u_dut.first == first_q &&
                          u_dut.pos_q == pos_q && u_dut.base_q == run_base &&
                          u_dut.prev_q == prev_q));
      f_run_shape :
      assert (!open_q || (pos_q != '0 && pos_q <= LastWindowRound &&
                          expected_q == first_q + index_t'(pos_q) &&
                          run_offset_q + ring_ptr_t'(pos_q) == held_q));
      f_tail : assert (queued_q != '0 || tail_next == (current_valid_q ? current_commit : '0));
      f_write : assert (u_dut.write_q == write_entry && oldest_q < ring_ptr_t'(RingRounds));
      f_now : assert (free.now == now_q);
      f_carry : assert (u_dut.carry_q == carry_q);
      f_current :
      assert (!current_valid_q || (current_legal && current_q.offset == '0 &&
                                   ring_ptr_t'(current_q.rounds) <= held_q));
      f_started :
      assert (!current_valid_q || (u_dut.started_base_q == oldest_q &&
                                      u_dut.started_carry_q == current_carry_q));
      f_watched_held : assert (!watched_q || ahead_q < held_q);
      f_watched_entry : assert (!watched_q || u_dut.ring_q[watched_entry] == watched_bits_q);
      f_run_round :
      assert (!(watched_q && in_run) ||
              watched_index_q == first_q + index_t'(ahead_q - run_offset_q));
      f_current_round :
      assert (!(watched_q && current_valid_q && ahead_q < ring_ptr_t'(current_q.rounds)) ||
              watched_index_q == current_q.first + index_t'(ahead_q));
    end
  end

  // every queued window starts where the one before it ends its commit, and holds the watched
  // round at its own window round
  for (genvar i = 0; i < QueueSlots; i++) begin : g_queue
    declared_t entry;
    ring_ptr_t expected_offset;
    ring_ptr_t entry_next;
    logic      entry_legal;
    logic      last;
    logic      holds_watched;

    assign entry = declared_q[i];
    assign entry_next = entry.offset + committed(entry);
    assign entry_legal = legal(entry);
    assign last = queue_count_t'(i + 1) == queued_q;
    assign holds_watched = watched_q && ahead_q >= entry.offset &&
        ahead_q < entry.offset + ring_ptr_t'(entry.rounds);

    if (i == 0) begin : g_head
      assign expected_offset = current_valid_q ? current_commit : '0;
    end else begin : g_next
      assign expected_offset = g_queue[i-1].entry_next;
    end

    always_comb begin
      if (rst_n && queue_count_t'(i) < queued_q) begin
        f_queue_entry : assert (u_dut.queue_q[i] == placed(entry, oldest_q));
        f_queue_chain :
        assert (entry.offset == expected_offset && entry_legal &&
                entry.offset + ring_ptr_t'(entry.rounds) <= held_q &&
                (!last || entry_next == tail_next));
        f_queue_round :
        assert (!holds_watched || watched_index_q == entry.first + index_t'(ahead_q - entry.offset));
      end
    end
  end

  // covers
  always_comb begin
    if (rst_n) begin
      c_queue_full : cover (queued_q == queue_count_t'(QueueSlots));
      c_watched_read : cover (asked && ahead_q != '0);
      c_carry_read : cover (asked && ahead_q == '0 && reading_carry != '0);
      c_ring_full : cover (held_q == ring_ptr_t'(RingRounds));
      c_freed_after_full : cover (leaves && seen_full_q);
    end
  end

  // The deep covers take one run that never breaks, and no window starts before the ring is
  // full, so that the solver does not have to rule out every shorter trace.
  if (GUIDED) begin : g_guided
    logic ring_full_seen_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_full_seen_q <= 1'b0;
      end else if (held_q == ring_ptr_t'(RingRounds)) begin
        ring_full_seen_q <= 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        assume (pick_tvalid && !beat_final && index == (open_q ? expected_q : '0));
        assume (!pick_start || ring_full_seen_q || held_q == ring_ptr_t'(RingRounds));
      end
    end
  end
endmodule
