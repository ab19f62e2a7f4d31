module tb_stream;
  import sar_pkg::*;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam time Period = 10;
  localparam int unsigned MaxWindows = 4096;

  typedef enum int {
    INJECT_NONE,
    INJECT_EDGE_EARLY,
    INJECT_EDGE,
    INJECT_PEEL,
    INJECT_BUDGET
  } inject_e;

  typedef struct {
    round_index_t first_round;
    int unsigned  rounds;
    int unsigned  span;          // rounds of events the window holds
    bit           final_window;
    bit           closing;
    int unsigned  run;
    int unsigned  first_local;   // run round of local round 0
    longint       stamp;         // acceptance edge of its last round
  } window_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  int unsigned base_list[6] = '{0, 12, 13, 25, 26, 38};

  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [BeatWidth-1:0] s_axis_tdata = '0;

  sar_ctrl_if ctrl ();
  sar_win_if win ();
  sar_csr_if csr ();
  sar_defect_if defects ();
  sar_seedrd_if seeds ();
  sar_carry_if carry ();

  int unsigned checks = 0;
  int unsigned errors = 0;
  longint cycle = 0;

  sar_ingest u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .win(win.ingest),
      .ctrl(ctrl.ingest),
      .defects(defects.src),
      .seeds(seeds.store),
      .carry(carry.sink),
      .csr(csr.ingest)
  );

  sar_seq u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .win  (win.seq),
      .ctrl (ctrl.seq),
      .csr  (csr.seq)
  );

  always #(Period / 2) clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // edges since time zero, the same in every process at a clock edge
  function automatic longint edge_now();
    return ($time + Period / 2) / Period;
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%s", what);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // reference model of runs and windows, fed with every beat at its acceptance

  typedef enum int {
    M_RESYNC,
    M_IDLE,
    M_RUN
  } m_state_e;

  m_state_e     m_state;
  round_index_t m_expected;
  check_mask_t  m_prev;
  check_mask_t  m_events     [$];
  round_index_t m_index      [$];
  int unsigned  m_emitted;
  int unsigned  m_run;
  window_t      m_windows    [$];
  int unsigned  m_seq_errors;
  int unsigned  m_dropped;

  function automatic void model_reset();
    m_state = M_RESYNC;
    m_expected = '0;
    m_prev = '0;
    m_events.delete();
    m_index.delete();
    m_emitted = 0;
    m_run++;
  endfunction

  function automatic void emit(input int unsigned n, input int unsigned rounds, input bit fin,
                               input bit closing, input longint stamp);
    window_t w;
    w.first_round = m_index[13*n];
    w.rounds = rounds;
    w.span = (fin || closing) ? rounds : WindowRounds;
    w.final_window = fin;
    w.closing = closing;
    w.run = m_run;
    w.first_local = 13 * n;
    w.stamp = stamp;
    m_windows.push_back(w);
  endfunction

  function automatic void close_run();
    int unsigned last;
    last = m_events.size() - 1;
    emit(m_emitted, last - 13 * m_emitted + 1, 1'b0, 1'b1, 0);
    m_state = M_IDLE;
  endfunction

  function automatic void start_run();
    m_run++;
    m_events.delete();
    m_index.delete();
    m_prev = '0;
    m_emitted = 0;
    m_state = M_RUN;
  endfunction

  function automatic void add_round(input logic [BeatWidth-1:0] beat, input longint stamp);
    int unsigned r;
    int unsigned n;
    bit fin;
    check_mask_t meas;
    meas = beat[Checks-1:0];
    fin = beat[BeatFinalBit];
    r = m_events.size();
    m_events.push_back(meas ^ m_prev);
    m_index.push_back(beat[BeatIndexLsb+:RoundIndexWidth]);
    m_prev = meas;
    m_expected = beat[BeatIndexLsb+:RoundIndexWidth] + 1;
    if (fin) begin
      n = 0;
      while (13 * (n + 1) + 13 <= r) n++;
      emit(n, r - 13 * n + 1, 1'b1, 1'b0, stamp);
      m_state = M_IDLE;
    end else if (r >= 25 && (r - 25) % 13 == 0) begin
      emit((r - 25) / 13, 13, 1'b0, 1'b0, stamp);
      m_emitted = (r - 25) / 13 + 1;
    end
  endfunction

  function automatic void model_beat(input logic [BeatWidth-1:0] beat, input longint stamp);
    round_index_t index;
    bit fin;
    index = beat[BeatIndexLsb+:RoundIndexWidth];
    fin   = beat[BeatFinalBit];
    case (m_state)
      M_RUN: begin
        if (index == m_expected) begin
          add_round(beat, stamp);
        end else begin
          m_seq_errors++;
          close_run();
          if (index == 0) begin
            start_run();
            add_round(beat, stamp);
          end else begin
            m_dropped++;
            m_state = M_RESYNC;
          end
        end
      end
      M_IDLE: begin
        if (index == 0) begin
          start_run();
          add_round(beat, stamp);
        end else begin
          m_seq_errors++;
          m_dropped++;
          m_state = M_RESYNC;
        end
      end
      default: begin
        if (index == 0) begin
          start_run();
          add_round(beat, stamp);
        end else begin
          m_dropped++;
          if (fin) m_state = M_IDLE;
        end
      end
    endcase
  endfunction

  // the model keeps each run's events by window, for the defect check
  check_mask_t w_events[MaxWindows][$];

  // ---------------------------------------------------------------------------------------------
  // stream driver and acceptance monitor

  logic [BeatWidth-1:0] pending_beat;
  longint pending_stamp;
  bit pending_valid = 1'b0;
  int unsigned beats_taken = 0;
  int unsigned ready_low_cycles = 0;

  // a beat is stamped at the edge the port takes it, also when it then waits for a slot
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid = 1'b0;
    end else begin
      if (pending_valid && s_axis_tready) begin
        int unsigned first_new;
        first_new = m_windows.size();
        model_beat(pending_beat, pending_stamp);
        for (int unsigned i = first_new; i < m_windows.size(); i++) begin
          w_events[i] = '{};
          for (int unsigned t = 0; t < m_windows[i].span && !m_windows[i].closing; t++) begin
            w_events[i].push_back(m_events[m_windows[i].first_local+t]);
          end
        end
        pending_valid = 1'b0;
      end
      if (s_axis_tvalid && s_axis_tready) begin
        pending_beat  = s_axis_tdata;
        pending_stamp = edge_now();
        pending_valid = 1'b1;
        beats_taken++;
      end
      if (!s_axis_tready) ready_low_cycles++;
    end
  end

  task automatic send(input round_index_t index, input check_mask_t meas, input bit fin,
                      input int unsigned gap = 0);
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= {index, 11'd0, fin, meas};
    @(posedge clk);
    while (!s_axis_tready) @(posedge clk);
    s_axis_tvalid <= 1'b0;
    repeat (gap) @(posedge clk);
  endtask

  function automatic check_mask_t random_meas(input int unsigned density);
    check_mask_t m;
    for (int c = 0; c < Checks; c++) m[c] = $urandom_range(999) < density;
    return m;
  endfunction

  // one run of rounds first .. first + count - 1; final on the last when fin is set
  task automatic run_rounds(input round_index_t first, input int unsigned count, input bit fin,
                            input int unsigned density = 30, input int unsigned gap_max = 3);
    for (int unsigned i = 0; i < count; i++) begin
      send(first + i, random_meas(density), fin && i == count - 1, $urandom_range(gap_max));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // engine stand-in

  inject_e inject[MaxWindows];
  int unsigned opened = 0;
  int unsigned committed = 0;
  bit grow_busy = 1'b0;
  bit peel_busy = 1'b0;
  int unsigned grow_left = 0;
  int unsigned peel_left = 0;
  int unsigned early_left = 0;
  int unsigned drain_left = 0;
  int unsigned grow_min = 5;
  int unsigned grow_max = 40;
  coord_t streamed[$];
  int unsigned seed_index = 0;
  bit seed_read_q[2] = '{1'b0, 1'b0};
  int unsigned seed_read_index[2];
  bit inject_fired[MaxWindows];
  int unsigned dropped_pulses = 0;
  int unsigned seq_err_pulses = 0;
  int unsigned seq_phase_hits[8];
  int unsigned seq_close_hits = 0;
  int unsigned seq_close_idle = 0;
  bit closing_now = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl.seed_idle <= 1'b1;
      ctrl.grow_done <= 1'b0;
      ctrl.grow_idle <= 1'b1;
      ctrl.fail_edge <= 1'b0;
      ctrl.uf_idle <= 1'b1;
      ctrl.graph_idle <= 1'b1;
      ctrl.peel_done <= 1'b0;
      ctrl.peel_idle <= 1'b1;
      ctrl.fail_peel <= 1'b0;
      defects.ready <= 1'b0;
      seeds.req <= 1'b0;
      seeds.index <= '0;
      grow_busy   = 1'b0;
      peel_busy   = 1'b0;
      early_left  = 0;
      drain_left  = 0;
      seed_read_q = '{1'b0, 1'b0};
      streamed.delete();
    end else begin
      ctrl.grow_done <= 1'b0;
      ctrl.fail_edge <= 1'b0;
      ctrl.peel_done <= 1'b0;
      ctrl.fail_peel <= 1'b0;
      seeds.req <= 1'b0;
      defects.ready <= $urandom_range(3) != 0;
      if (csr.dropped) dropped_pulses++;
      if (csr.seq_err) seq_err_pulses++;

      if (defects.valid && defects.ready) streamed.push_back(defects.vertex);

      // read data follows the request by one cycle
      if (seed_read_q[1]) begin
        check(seed_read_index[1] < streamed.size() && seeds.rdata == streamed[seed_read_index[1]],
              $sformatf("window %0d: store entry %0d", opened - 1, seed_read_index[1]));
      end
      seed_read_q[1] = seed_read_q[0];
      seed_read_index[1] = seed_read_index[0];
      seed_read_q[0] = 1'b0;

      if (u_ingest.seq_error) begin
        seq_phase_hits[ctrl.phase]++;
        if (win.seq_close) seq_close_hits++;
      end
      if (win.seq_close) closing_now = 1'b1;
      if (win.seq_close && ctrl.phase == PHASE_IDLE) seq_close_idle++;

      if (ctrl.open) begin
        closing_now = win.open_closing;
        opened++;
        streamed.delete();
        inject_fired[opened-1] = 1'b0;
        if (inject[opened-1] == INJECT_EDGE_EARLY) early_left = $urandom_range(2, 12);
      end

      if (early_left != 0) begin
        early_left--;
        if (early_left == 0 && !ctrl.abort && !closing_now && !win.seq_close &&
            (ctrl.phase == PHASE_SEED || ctrl.phase == PHASE_GROW)) begin
          ctrl.fail_edge <= 1'b1;
          inject_fired[opened-1] = 1'b1;
        end
      end

      if (ctrl.abort) begin
        grow_busy  = 1'b0;
        peel_busy  = 1'b0;
        early_left = 0;
        drain_left = $urandom_range(1, 15);
      end else if (ctrl.grow_start) begin
        grow_busy = 1'b1;
        grow_left = $urandom_range(grow_min, grow_max);
      end else if (ctrl.peel_start) begin
        peel_busy  = 1'b1;
        peel_left  = $urandom_range(2, 20);
        seed_index = 0;
      end

      if (drain_left != 0) drain_left--;

      if (grow_busy && !ctrl.abort) begin
        if (inject[opened-1] == INJECT_BUDGET) begin
          // never finishes
        end else if (grow_left != 0) begin
          grow_left--;
          if (grow_left == 2 && inject[opened-1] == INJECT_EDGE) begin
            ctrl.fail_edge <= 1'b1;
            inject_fired[opened-1] = 1'b1;
          end
        end else begin
          ctrl.grow_done <= 1'b1;
          grow_busy = 1'b0;
        end
      end

      if (peel_busy && !ctrl.abort) begin
        if (seed_index < seeds.count) begin
          seeds.req   <= 1'b1;
          seeds.index <= 9'(seed_index);
          seed_read_q[0] = 1'b1;
          seed_read_index[0] = seed_index;
          seed_index++;
        end else if (peel_left != 0) begin
          peel_left--;
          if (peel_left == 1 && inject[opened-1] == INJECT_PEEL) begin
            ctrl.fail_peel <= 1'b1;
            inject_fired[opened-1] = 1'b1;
          end
        end else begin
          ctrl.peel_done <= 1'b1;
          peel_busy = 1'b0;
        end
      end

      ctrl.grow_idle <= !grow_busy && drain_left == 0;
      ctrl.uf_idle <= !grow_busy && !peel_busy && drain_left == 0;
      ctrl.graph_idle <= !grow_busy && drain_left == 0;
      ctrl.peel_idle <= !peel_busy && drain_left == 0;
      ctrl.seed_idle <= drain_left == 0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // commit stand-in: record queue, master and carry

  typedef struct {
    bit failed;
    cause_e cause;
    bit timed;
    bit final_window;
    int unsigned ordinal;
  } queued_t;

  queued_t queue[$];
  bit build_q = 1'b0;
  queued_t build_rec;
  logic master_stall;
  int unsigned stall_left = 0;
  check_mask_t carry_of[MaxWindows];
  bit carry_sent[MaxWindows];
  longint expected_latency[$];
  int unsigned records_taken = 0;
  int unsigned causes_seen[8];

  assign master_stall = stall_left != 0;
  assign ctrl.queue_count = 2'(queue.size());
  assign csr.rec_taken = queue.size() != 0 && !master_stall && rst_n;
  assign csr.rec_failed = queue.size() != 0 ? queue[0].failed : 1'b0;
  assign csr.rec_cause = queue.size() != 0 ? queue[0].cause : CAUSE_NONE;
  assign csr.rec_timed = queue.size() != 0 ? queue[0].timed : 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      build_q = 1'b0;
      ctrl.commit_done <= 1'b0;
      carry.valid <= 1'b0;
    end else begin
      ctrl.commit_done <= 1'b0;
      carry.valid <= 1'b0;
      if (stall_left != 0) stall_left--;
      if (csr.rec_taken) begin
        records_taken++;
        if (queue[0].timed) begin
          longint latency;
          latency = edge_now() - m_windows[queue[0].ordinal].stamp;
          expected_latency.push_back(latency > 65535 ? 65535 : latency);
        end
        void'(queue.pop_front());
      end
      if (build_q) begin
        queue.push_back(build_rec);
        ctrl.commit_done <= 1'b1;
        if (!build_rec.failed && !build_rec.final_window) begin
          check_mask_t mask;
          mask = random_meas(40);
          carry.valid <= 1'b1;
          carry.mask  <= mask;
          carry_of[build_rec.ordinal]   = mask;
          carry_sent[build_rec.ordinal] = 1'b1;
        end
        build_q = 1'b0;
      end
      if (ctrl.commit_req) begin
        check(queue.size() < 2 || csr.rec_taken, "record queue overflow");
        check_record(committed);
        build_rec.failed = ctrl.rec_failed;
        build_rec.cause = ctrl.rec_failed ? ctrl.rec_cause : CAUSE_NONE;
        build_rec.timed = ctrl.rec_timed;
        build_rec.final_window = ctrl.rec_final;
        build_rec.ordinal = committed;
        causes_seen[build_rec.cause]++;
        carry_sent[committed] = 1'b0;
        committed++;
        build_q = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && csr.lat_valid) begin
      if (expected_latency.size() == 0) begin
        check(1'b0, "latency with no timed record taken");
      end else begin
        longint expected;
        expected = expected_latency.pop_front();
        check(csr.lat_value == 16'(expected), $sformatf(
              "latency %0d, expected %0d", csr.lat_value, expected));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // record and defect checks at commit_req

  function automatic bit carry_applies(input int unsigned k);
    if (k == 0) return 1'b0;
    if (m_windows[k].closing || m_windows[k].first_local == 0) return 1'b0;
    return carry_sent[k-1];
  endfunction

  task automatic check_record(input int unsigned k);
    window_t w;
    coord_t expected[$];
    check_mask_t ev;
    bit overflow;
    cause_e cause;
    if (k >= m_windows.size()) begin
      check(1'b0, $sformatf("record %0d with no window expected", k));
      return;
    end
    w = m_windows[k];
    for (int unsigned t = 0; t < w_events[k].size(); t++) begin
      ev = w_events[k][t];
      if (t == 0 && carry_applies(k)) ev = ev ^ carry_of[k-1];
      for (int c = 0; c < Checks; c++) begin
        if (ev[c]) expected.push_back('{round: round_t'(t), row: 4'(c / 6), slot: 3'(c % 6)});
      end
    end
    overflow = expected.size() > DefectDepth;
    if (w.closing) cause = CAUSE_SEQUENCE;
    else if (overflow) cause = CAUSE_DEFECT;
    else if (inject[k] == INJECT_EDGE_EARLY && inject_fired[k]) cause = CAUSE_EDGE;
    else if (inject[k] == INJECT_EDGE) cause = CAUSE_EDGE;
    else if (inject[k] == INJECT_PEEL) cause = CAUSE_PEEL;
    else if (inject[k] == INJECT_BUDGET) cause = CAUSE_BUDGET;
    else cause = CAUSE_NONE;

    check(ctrl.rec_first_round == w.first_round, $sformatf(
          "record %0d first round %0d, expected %0d", k, ctrl.rec_first_round, w.first_round));
    check(ctrl.rec_rounds == 5'(w.rounds), $sformatf(
          "record %0d rounds %0d, expected %0d", k, ctrl.rec_rounds, w.rounds));
    check(ctrl.rec_final == w.final_window, $sformatf(
          "record %0d final %0d, expected %0d", k, ctrl.rec_final, w.final_window));
    check(ctrl.rec_last == (w.final_window || w.closing), $sformatf(
          "record %0d last %0d", k, ctrl.rec_last));
    check(ctrl.rec_timed == !w.closing, $sformatf("record %0d timed %0d", k, ctrl.rec_timed));
    check(ctrl.rec_failed == (cause != CAUSE_NONE), $sformatf(
          "record %0d failed %0d, expected cause %0d", k, ctrl.rec_failed, cause));
    if (cause != CAUSE_NONE) begin
      check(ctrl.rec_cause == cause, $sformatf(
            "record %0d cause %0d, expected %0d", k, ctrl.rec_cause, cause));
    end

    // defects: all of them for a good window, a prefix for a failed one
    if (!w.closing) begin
      if (cause == CAUSE_NONE || cause == CAUSE_PEEL) begin
        check(streamed.size() == expected.size(), $sformatf(
              "record %0d: %0d defects streamed, expected %0d", k, streamed.size(), expected.size()
              ));
      end else begin
        check(streamed.size() <= expected.size() && streamed.size() <= DefectDepth, $sformatf(
              "record %0d: %0d defects streamed, at most %0d expected",
              k,
              streamed.size(),
              expected.size()
              ));
      end
      for (int unsigned i = 0; i < streamed.size() && i < expected.size(); i++) begin
        check(streamed[i] == expected[i], $sformatf(
              "record %0d defect %0d: %p, expected %p", k, i, streamed[i], expected[i]));
      end
      if (overflow) begin
        check(streamed.size() == DefectDepth, $sformatf(
              "record %0d: %0d defects before overflow", k, streamed.size()));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // register stand-in

  always @(posedge clk) begin
    if (!rst_n) begin
      csr.budget_pending <= 1'b0;
    end else if (csr.apply) begin
      csr.budget_pending <= 1'b0;
    end
  end

  task automatic set_budget(input int unsigned budget);
    @(posedge clk);
    csr.shadow_budget  <= 16'(budget);
    csr.budget_pending <= 1'b1;
    @(posedge clk);
  endtask

  task automatic drain(input int unsigned limit = 100_000);
    int unsigned waited;
    waited = 0;
    stall_left = 0;
    repeat (3) @(posedge clk);
    while ((committed < m_windows.size() || queue.size() != 0 || pending_valid) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (5) @(posedge clk);
    if (committed != m_windows.size()) begin
      $display("drain: sequencer state %0d, slots %0d, run state %0d", u_seq.state_q,
               u_ingest.count_q, u_ingest.state_q);
      for (int i = committed; i < m_windows.size(); i++) $display("  expected %p", m_windows[i]);
    end
    check(committed == m_windows.size(), $sformatf(
          "%0d records committed, %0d windows expected", committed, m_windows.size()));
    check(queue.size() == 0 && expected_latency.size() == 0, "records or latencies left");
    check(csr.slots_held == 0 || csr.run_open, "slots held with no run open");
  endtask

  task automatic do_reset(input int unsigned cycles_low);
    @(negedge clk);
    rst_n <= 1'b0;
    s_axis_tvalid <= 1'b0;
    repeat (cycles_low) @(negedge clk);
    check(s_axis_tready === 1'b0, "tready high in reset");
    // windows the model expected but the reset threw away are forgotten
    while (m_windows.size() > committed) void'(m_windows.pop_back());
    for (int unsigned i = committed; i < MaxWindows; i++) inject[i] = INJECT_NONE;
    opened = committed;
    model_reset();
    expected_latency.delete();
    csr.shadow_budget <= 16'(BudgetReset);
    @(posedge clk);
    #1;
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------

  function automatic bit phases_hit();
    return seq_phase_hits[PHASE_SEED] != 0 && seq_phase_hits[PHASE_GROW] != 0 &&
        seq_phase_hits[PHASE_PEEL] != 0 && seq_phase_hits[PHASE_WAIT] != 0 &&
        seq_phase_hits[PHASE_IDLE] != 0;
  endfunction

  initial begin
    int unsigned base;
    int unsigned pulses_dropped;
    int unsigned pulses_seq_err;
    int unsigned model_dropped;
    int unsigned model_seq_errors;
    int unsigned waited;
    for (int i = 0; i < MaxWindows; i++) inject[i] = INJECT_NONE;
    csr.shadow_budget = 16'(BudgetReset);
    csr.generation = '0;
    m_run = 0;
    model_reset();
    repeat (4) @(posedge clk);

    // a beat in the first cycle after reset, index 0: it starts a run
    @(negedge clk);
    rst_n <= 1'b1;
    s_axis_tvalid <= 1'b1;
    s_axis_tdata <= {32'd0, 11'd0, 1'b0, random_meas(30)};
    @(posedge clk);
    check(s_axis_tready === 1'b1, "tready low in the first cycle after reset");
    s_axis_tvalid <= 1'b0;
    run_rounds(1, 60, 1'b1);
    drain();
    $display("normal run: %0d records", committed);

    // final-round flag on rounds 0, 12, 13, 25, 26, 38 and a long run
    foreach (base_list[i]) begin
      run_rounds(0, base_list[i] + 1, 1'b1);
      drain();
    end
    run_rounds(0, 400, 1'b1, 30, 0);
    drain();
    $display("final flags: %0d records", committed);

    // a stalled master holds back openings and then tready
    stall_left = 3000;
    run_rounds(0, 120, 1'b1, 30, 0);
    check(ready_low_cycles != 0, "tready never went low with the master stalled");
    drain();
    stall_left = 3000;
    for (int r = 0; r < 7; r++) begin
      send(0, random_meas(30), 1'b1, 0);
    end
    repeat (200) @(posedge clk);
    drain();
    $display("stalled master: %0d records, tready low %0d cycles", committed, ready_low_cycles);

    // a window that failed before it was ready becomes the closing window
    for (int trial = 0; trial < 3; trial++) begin
      inject[opened] = INJECT_EDGE_EARLY;
      run_rounds(0, 8 + 13 * trial, 1'b0, 8, 12);
      if (trial == 2) run_rounds(21, 3, 1'b0, 8, 12);
      send(0, random_meas(8), 1'b0, 4);
      run_rounds(1, 20, 1'b1, 8, 1);
      drain();
    end
    check(seq_phase_hits[PHASE_WAIT] != 0, "no sequence error in the wait phase");

    // a sequence error in the cycles around the opening of the window it closes
    for (int gap = 0; gap < 4; gap++) begin
      send(0, random_meas(8), 1'b0, gap);
      send(7, random_meas(8), 1'b1, 0);
      drain();
    end

    // sequence errors at many points of a window's life
    for (int trial = 0; trial < 60; trial++) begin
      int unsigned length;
      int unsigned gap;
      // half the trials break the run just after a window became ready
      length = (trial % 2 == 0) ? $urandom_range(1, 70) : 26 + 13 * $urandom_range(0, 3);
      gap = $urandom_range(2, 8);
      grow_min = (trial % 4 == 3) ? 2 : $urandom_range(2, 120);
      grow_max = grow_min + 40;
      if (trial % 5 == 4) stall_left = 400;
      if (trial % 4 == 1) inject[opened+$urandom_range(0, 1)] = INJECT_EDGE_EARLY;
      run_rounds(0, length, 1'b0, 8, gap);
      case (trial % 3)
        0: send(round_index_t'(length + 1 + $urandom_range(5)), random_meas(30), 1'b0, gap);
        1: send(0, random_meas(30), 1'b0, gap);
        default: send(round_index_t'(length + 7), random_meas(30), 1'b1, gap);
      endcase
      repeat ($urandom_range(
          0, 3
      ))
      send(round_index_t'($urandom_range(1, 100)), random_meas(30), 1'b0, gap);
      send(round_index_t'(9), random_meas(30), 1'b1, gap);
      drain();
    end
    grow_min = 5;
    grow_max = 40;
    $display("sequence errors: %0d records, phases idle %0d seed %0d grow %0d peel %0d wait %0d",
             committed, seq_phase_hits[PHASE_IDLE], seq_phase_hits[PHASE_SEED],
             seq_phase_hits[PHASE_GROW], seq_phase_hits[PHASE_PEEL], seq_phase_hits[PHASE_WAIT]);

    // index 0 restarts a run in mid-run, with the master stalled so that it waits for a slot
    run_rounds(0, 50, 1'b0, 30, 0);
    run_rounds(0, 30, 1'b1, 30, 0);
    drain();
    stall_left = 2000;
    run_rounds(0, 38, 1'b0, 30, 0);
    send(0, random_meas(30), 1'b0, 0);
    run_rounds(1, 20, 1'b1, 30, 0);
    drain();
    $display("restart at index 0: %0d records", committed);

    // defect store overflow before ready, with the final flag inside that window
    for (int r = 0; r < 21; r++) begin
      send(round_index_t'(r), (r % 2 == 0) ? '1 : '0, r == 20, 0);
    end
    drain();
    run_rounds(0, 30, 1'b0, 30, 0);
    for (int r = 30; r < 50; r++) begin
      send(round_index_t'(r), (r % 2 == 0) ? '1 : '0, r == 49, 0);
    end
    drain();
    $display("defect overflow: %0d records", committed);

    // injected failures in each phase
    inject[opened+1] = INJECT_EDGE;
    inject[opened+2] = INJECT_PEEL;
    inject[opened+3] = INJECT_EDGE_EARLY;
    run_rounds(0, 80, 1'b1, 30, 40);
    drain();

    // budget expiry at the floor and above it
    set_budget(32);
    for (int i = 0; i < 4; i++) inject[opened+i] = INJECT_BUDGET;
    run_rounds(0, 60, 1'b1, 30, 2);
    drain();
    set_budget(800);
    inject[opened]   = INJECT_BUDGET;
    inject[opened+2] = INJECT_BUDGET;
    run_rounds(0, 60, 1'b1, 30, 2);
    drain();
    set_budget(BudgetReset);
    run_rounds(0, 30, 1'b1, 30, 2);
    drain();
    $display("failures: %0d records, budget %0d edge %0d peel %0d defect %0d seq %0d", committed,
             causes_seen[CAUSE_BUDGET], causes_seen[CAUSE_EDGE], causes_seen[CAUSE_PEEL],
             causes_seen[CAUSE_DEFECT], causes_seen[CAUSE_SEQUENCE]);

    // reset in mid-stream, then resync through a final flag and a beat right after reset
    run_rounds(0, 45, 1'b0, 30, 1);
    do_reset(3);
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= {32'd46, 11'd0, 1'b0, random_meas(30)};
    @(posedge clk);
    check(s_axis_tready === 1'b1, "tready low in the first cycle after reset");
    s_axis_tvalid <= 1'b0;
    run_rounds(47, 10, 1'b1, 30, 0);
    run_rounds(0, 30, 1'b1, 30, 0);
    drain();
    run_rounds(0, 20, 1'b0, 30, 0);
    do_reset(2);
    run_rounds(21, 5, 1'b0, 30, 0);
    run_rounds(0, 40, 1'b1, 30, 0);
    drain();
    $display("reset: %0d records", committed);

    // the round index wraps inside a run
    run_rounds(0, 20, 1'b0, 30, 0);
    repeat (3) @(posedge clk);
    force u_ingest.expected_q = 32'hFFFF_FFF0;
    #1 release u_ingest.expected_q;
    m_expected = 32'hFFFF_FFF0;
    run_rounds(32'hFFFF_FFF0, 60, 1'b1, 30, 0);
    drain();
    $display("index wrap: %0d records", committed);

    // A beat dropped in the cycle before reset leaves its pulses in the flops that reset must
    // clear, so nothing of it may be counted after reset.
    run_rounds(0, 3, 1'b1, 30, 0);
    drain();
    pulses_dropped = dropped_pulses;
    pulses_seq_err = seq_err_pulses;
    model_dropped = m_dropped;
    model_seq_errors = m_seq_errors;
    send(5, random_meas(30), 1'b0, 1);
    do_reset(3);
    check(m_dropped == model_dropped + 1 && m_seq_errors == model_seq_errors + 1,
          "dropped before reset: the beat was not a dropped sequence error");
    repeat (4) @(posedge clk);
    check(dropped_pulses == pulses_dropped, "dropped before reset: drop counted after reset");
    check(seq_err_pulses == pulses_seq_err,
          "dropped before reset: sequence error counted after reset");
    m_dropped = model_dropped;
    m_seq_errors = model_seq_errors;
    run_rounds(0, 30, 1'b1, 30, 0);
    drain();
    $display("dropped before reset: %0d records", committed);

    // a sequence error while the next window waits for a record slot, with no window open
    stall_left = 3000;
    run_rounds(0, 39, 1'b0, 30, 0);
    waited = 0;
    while (!(ctrl.phase == PHASE_IDLE && ctrl.queue_count == 2'd2 && win.open_req) &&
           waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    repeat (3) @(posedge clk);
    check(ctrl.phase == PHASE_IDLE && csr.run_open && csr.slots_held == 2'd1,
          "error with no window open: the next window did not wait");
    send(100, random_meas(30), 1'b0, 2);
    drain();
    check(seq_close_idle == 0, $sformatf(
          "error with no window open: seq_close raised %0d times", seq_close_idle));
    $display("error with no window open: %0d records", committed);

    // random mix
    for (int trial = 0; trial < 40; trial++) begin
      if ($urandom_range(3) == 0) stall_left = $urandom_range(50, 3000);
      if ($urandom_range(3) == 0)
        inject[opened+$urandom_range(3)] = inject_e'($urandom_range(1, 3));
      run_rounds(0, $urandom_range(1, 90), $urandom_range(3) != 0, 30, $urandom_range(0, 30));
      if ($urandom_range(2) == 0) send(round_index_t'($urandom_range(5, 200)), '0, 1'b0, 0);
      drain();
    end

    check(phases_hit(), "a sequence error was not seen in every window phase");
    check(seq_close_hits != 0, "no open unready window became the closing window");
    check(seq_close_idle == 0, $sformatf(
          "seq_close raised %0d times with no window open", seq_close_idle));
    check(
        causes_seen[CAUSE_BUDGET] != 0 && causes_seen[CAUSE_DEFECT] != 0 &&
          causes_seen[CAUSE_SEQUENCE] != 0 && causes_seen[CAUSE_EDGE] != 0 &&
          causes_seen[CAUSE_PEEL] != 0,
        "a failure cause was never seen");
    check(seq_err_pulses == m_seq_errors, $sformatf(
          "%0d sequence errors, expected %0d", seq_err_pulses, m_seq_errors));
    check(dropped_pulses == m_dropped, $sformatf(
          "%0d beats dropped, expected %0d", dropped_pulses, m_dropped));

    $display("tb_stream: %0d beats, %0d records, %0d seq errors (%0d closing an open window)",
             beats_taken, committed, m_seq_errors, seq_close_hits);
    $display("tb_stream: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("%0d passed, 0 failed", checks);
    end else begin
      $display("%0d passed, %0d failed", checks - errors, errors);
      $error("tb_stream failed");
    end
    $finish;
  end

endmodule
