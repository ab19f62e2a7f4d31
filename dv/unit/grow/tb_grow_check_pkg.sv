package tb_grow_check_pkg;
  import sar_pkg::*;
  import tb_grow_ref_pkg::*;

  localparam int unsigned AbortIdleCycles = 16;
  localparam int unsigned ReportedMismatches = 8;

  // weight tables
  localparam int WeightsFlat[8] = '{8, 8, 8, 8, 8, 8, 8, 8};
  localparam int WeightsReview[8] = '{4, 4, 4, 4, 6, 6, 6, 8};
  localparam int WeightsExtreme[8] = '{0, 15, 3, 15, 0, 7, 15, 1};

  // groups of the window list
  typedef enum {
    GROUP_EMPTY,
    GROUP_REVIEW,
    GROUP_ERRORS,
    GROUP_DEFECTS,
    GROUP_EXTREME,
    GROUP_FINAL,
    GROUP_TIMING,
    GROUP_OVERFLOW,
    GROUP_ABORT,
    GROUP_STORE,
    GROUP_NEAR_FULL
  } group_e;

  // near-full windows, drawn on a seed of their own
  localparam int unsigned NearFullSeed = 7;
  localparam int NearFullLow = 960;
  localparam int NearFullWindows = 6;
  localparam int NearFullDraws = 600;

  // a weight table as the WEIGHTS register holds it, class 0 in the low nibble
  function automatic void unpack_weights(logic [31:0] value, output int table_out[8]);
    for (int k = 0; k < 8; k++) table_out[k] = int'(value[4*k+:4]);
  endfunction

  // defects of one round by in-round check index
  function automatic void add_round(ref int list[$], input int round, input int checks[$]);
    foreach (checks[k]) list.push_back(RoundChecks * round + checks[k]);
  endfunction

  function automatic coord_t coord_of(int v);
    coord_t c;
    c.round = round_t'(v / RoundChecks);
    c.row   = 4'((v % RoundChecks) / 6);
    c.slot  = 3'(v % 6);
    return c;
  endfunction

  // counts one mismatch and prints the first few
  function automatic void mismatch(ref int count, input string text);
    count++;
    if (count <= ReportedMismatches) $display("  %s", text);
  endfunction

  // control lines as the sequencer and ingest leave them between windows
  function automatic void idle_ctrl(virtual sar_ctrl_if ctrl);
    ctrl.phase = PHASE_IDLE;
    ctrl.open = 1'b0;
    ctrl.grow_start = 1'b0;
    ctrl.peel_start = 1'b0;
    ctrl.abort = 1'b0;
    ctrl.clear = 1'b0;
    ctrl.top_open = 1'b1;
    ctrl.last_round = round_t'(WindowRounds - 1);
    ctrl.extract_done = 1'b0;
  endfunction

  // The window list and its verdicts. A bench extends this class with its own run_window, which
  // drives one window and reads the result of the design.
  virtual class window_check;
    grow_ref model;

    int unsigned windows;
    int unsigned passed;
    int unsigned failed;
    longint unsigned total_steps;
    longint unsigned total_grow_cycles;

    // window under test
    string name;
    bit ok;

    // cluster roots of the design and the reference, paired one to one
    int to_model[int];
    int to_dut[int];

    function new(grow_ref model);
      this.model = model;
    endfunction

    pure virtual task run_window(string name, int list[$], bit top_open, int rounds,
                                 int table_in[8], int abort_at = -1, bit must_fail = 1'b0,
                                 int must_grow = -1);

    // Called before the defects of each window are drawn. Numbers drawn here shift the draws of
    // every later window, so the benches see different windows for the same seed.
    virtual function void pace(group_e group);
    endfunction

    // stimulus
    function void random_defects(int rounds, int per_mille, ref int list[$]);
      list.delete();
      for (int v = 0; v < RoundChecks * rounds; v++) begin
        if ($urandom_range(999) < per_mille) list.push_back(v);
      end
    endfunction

    // defects of random edge errors, each edge flipped with probability per_100k / 100000
    function void sampled_defects(int rounds, bit top_open, int per_100k, ref int list[$]);
      bit odd[VertexCount];
      model.build(rounds, top_open);
      list.delete();
      for (int e = 0; e < EdgeCount; e++) begin
        if (!model.present[e] || $urandom_range(99_999) >= per_100k) continue;
        odd[model.end_a[e]] ^= 1'b1;
        if (model.end_b[e] != Boundary) odd[model.end_b[e]] ^= 1'b1;
      end
      for (int v = 0; v < VertexCount; v++) begin
        if (odd[v]) list.push_back(v);
      end
    endfunction

    // verdicts
    function void open_window(string name, int list[$], bit top_open, int rounds, int table_in[8]);
      windows++;
      this.name = name;
      ok = 1'b1;
      model.build(rounds, top_open);
      model.run(list, table_in);
    endfunction

    function void fail(string text);
      $error("%s: %s", name, text);
      ok = 1'b0;
    endfunction

    // a window that raised fail_edge
    function string overflow_verdict();
      if (model.must_fail) return "store overflow, as required";
      if (model.store_bound > StoreLimit) return "store overflow, above the bound";
      fail($sformatf(
           "unexpected store overflow, bound %0d (step %0d: %0d edges, %0d vertices, %0d kept)",
           model.store_bound,
           model.bound_step,
           model.bound_edges,
           model.bound_vertices,
           model.bound_kept
           ));
      return "unexpected overflow";
    endfunction

    // a window that grew to the end
    function void finished_growth(longint unsigned cycles);
      string text;
      text = $sformatf("the store count reaches %0d, but fail_edge was not raised", model.max_live);
      if (model.must_fail) fail(text);
      total_steps += model.steps;
      total_grow_cycles += cycles;
    endfunction

    function void close_window();
      if (ok) passed++;
      else failed++;
    endfunction

    function void clear_pairs();
      to_model.delete();
      to_dut.delete();
    endfunction

    // a vertex whose root breaks the pairing counts as a mismatch
    function bit same_cluster(int vertex, int dut_root, int ref_root, ref int mismatches);
      if (!to_model.exists(dut_root)) to_model[dut_root] = ref_root;
      if (!to_dut.exists(ref_root)) to_dut[ref_root] = dut_root;
      if (to_model[dut_root] == ref_root && to_dut[ref_root] == dut_root) return 1'b1;
      mismatch(mismatches, $sformatf(
               "vertex %0d: in the cluster of %0d, expected with %0d", vertex, dut_root, ref_root));
      return 1'b0;
    endfunction

    // window list
    task run_windows();
      int sizes[5] = '{1, 5, 14, 20, 26};
      int list[$];
      int table_random[8];
      int a;
      int b;
      int c;

      pace(GROUP_EMPTY);
      list.delete();
      run_window("empty", list, 1'b1, 26, WeightsFlat);

      // a and b spacelike neighbours, c two rounds above a
      a = RoundChecks * 5 + 6 * 6 + 2;
      b = RoundChecks * 5 + 6 * 7 + 2;
      c = RoundChecks * 7 + 6 * 6 + 2;
      list = '{a, b, c};
      pace(GROUP_REVIEW);
      run_window("frozen edge revived", list, 1'b1, 26, WeightsReview, -1, 1'b0,
                 RoundEdges * 5 + 169 + 38);

      // sampled errors at several rates, equal and random weights
      for (int w = 0; w < 16; w++) begin
        int rate;
        bit top_open;
        int rounds;
        rate = (w % 4 == 0) ? 100 : (w % 4 == 1) ? 300 : (w % 4 == 2) ? 600 : 1000;
        top_open = w % 3 != 2;
        rounds = top_open ? 26 : 14 + $urandom_range(12);
        pace(GROUP_ERRORS);
        sampled_defects(rounds, top_open, rate, list);
        if (w < 8) begin
          run_window($sformatf("errors %0d/100k flat", rate), list, top_open, rounds, WeightsFlat);
        end else begin
          foreach (table_random[k]) table_random[k] = 1 + $urandom_range(14);
          table_random[$urandom_range(6)] = 0;
          table_random[$urandom_range(6)] = 15;
          run_window($sformatf("errors %0d/100k weights", rate), list, top_open, rounds,
                     table_random);
        end
      end

      // defects placed independently
      for (int w = 0; w < 3; w++) begin
        int per_mille;
        per_mille = (w == 0) ? 2 : (w == 1) ? 5 : 9;
        pace(GROUP_DEFECTS);
        random_defects(26, per_mille, list);
        run_window($sformatf("defects %0d/1000", per_mille), list, 1'b1, 26, WeightsFlat);
      end

      pace(GROUP_EXTREME);
      sampled_defects(26, 1'b1, 300, list);
      run_window("weights 0 and 15", list, 1'b1, 26, WeightsExtreme);

      // final windows with a closed top
      foreach (sizes[k]) begin
        pace(GROUP_FINAL);
        sampled_defects(sizes[k], 1'b0, 300, list);
        run_window($sformatf("final, %0d rounds", sizes[k]), list, 1'b0, sizes[k], WeightsFlat);
      end

      for (int w = 0; w < 6; w++) begin
        pace(GROUP_TIMING);
        sampled_defects(26, 1'b1, 100, list);
        if (w < 3) run_window("timing 100/100k flat", list, 1'b1, 26, WeightsFlat);
        else run_window("timing 100/100k 4-6-6", list, 1'b1, 26, WeightsReview);
      end

      // scattered defects overflow the store
      pace(GROUP_OVERFLOW);
      random_defects(26, 110, list);
      run_window("store overflow", list, 1'b1, 26, WeightsFlat, -1, 1'b1);

      // abort in mid-growth, then a window that must see a clean state
      pace(GROUP_ABORT);
      sampled_defects(26, 1'b1, 300, list);
      run_window("abort in growth", list, 1'b1, 26, WeightsFlat, 150);
      pace(GROUP_ABORT);
      sampled_defects(26, 1'b1, 300, list);
      run_window("after abort", list, 1'b1, 26, WeightsFlat);

      store_windows();
      near_full_windows();
    endtask

    // directed windows whose store bound lies near the store size
    task store_windows();
      int list[$];
      int table_in[8];

      list.delete();
      add_round(list, 0, '{25, 30, 61, 66});
      add_round(list, 6, '{57, 64});
      add_round(list, 7, '{57, 63});
      add_round(list, 8, '{74});
      add_round(list, 9, '{74});
      add_round(list, 10, '{18, 25, 54, 60});
      add_round(list, 12, '{7});
      add_round(list, 13, '{7, 32, 39});
      add_round(list, 14, '{12, 21, 27});
      add_round(list, 16, '{5});
      add_round(list, 17, '{1, 5, 6, 54});
      add_round(list, 18, '{39, 45, 54, 55, 62});
      add_round(list, 19, '{26, 34, 41});
      add_round(list, 20, '{31});
      add_round(list, 22, '{9});
      add_round(list, 23, '{15});
      add_round(list, 24, '{41, 43, 46});
      add_round(list, 25, '{49});
      unpack_weights(32'hB00A_00E2, table_in);
      pace(GROUP_STORE);
      run_window("store bound, B00A00E2", list, 1'b1, 26, table_in);

      list.delete();
      add_round(list, 0, '{6, 13, 68});
      add_round(list, 1, '{41, 56, 68, 82});
      add_round(list, 2, '{41, 56, 82});
      add_round(list, 4, '{10, 17});
      add_round(list, 11, '{19, 27});
      add_round(list, 12, '{19, 27});
      add_round(list, 16, '{60});
      add_round(list, 17, '{54, 56, 60});
      add_round(list, 18, '{54, 56});
      add_round(list, 19, '{0, 19, 60, 72});
      add_round(list, 20, '{0, 25, 72});
      add_round(list, 21, '{42, 48});
      add_round(list, 25, '{46, 62, 78});
      unpack_weights(32'h52ED_9321, table_in);
      pace(GROUP_STORE);
      run_window("store bound, 52ED9321", list, 1'b1, 26, table_in);
    endtask

    // Candidates are drawn on a seed of their own, so every bench seed runs the same windows, and
    // the state of the bench's draws is put back before they run. Half of the windows have flat
    // weights and grow in one or two steps, the other half random weights and many steps.
    task near_full_windows();
      process thread;
      string bench_state;
      int found[2];
      int count;
      int kind;
      int rate;
      int table_in[8];
      string name;
      int rates[NearFullWindows];
      int kinds[NearFullWindows];
      int tables[NearFullWindows][8];
      int lists[NearFullWindows][$];

      thread = process::self();
      bench_state = thread.get_randstate();
      thread.srandom(NearFullSeed);
      found = '{0, 0};
      count = 0;
      for (int draw = 0; draw < NearFullDraws && count < NearFullWindows; draw++) begin
        kind = draw % 2;
        if (kind == 0) begin
          rate = 600 + $urandom_range(300);
          table_in = WeightsFlat;
        end else begin
          rate = 100 + $urandom_range(200);
          foreach (table_in[k]) table_in[k] = $urandom_range(15);
        end
        if (found[kind] == NearFullWindows / 2) continue;
        sampled_defects(26, 1'b1, rate, lists[count]);
        model.run(lists[count], table_in);
        if (model.store_bound < NearFullLow || model.store_bound > StoreLimit) continue;
        rates[count]  = rate;
        kinds[count]  = kind;
        tables[count] = table_in;
        found[kind]++;
        count++;
      end
      thread.set_randstate(bench_state);

      for (int w = 0; w < count; w++) begin
        name = $sformatf("near full %0d/100k %s", rates[w], (kinds[w] == 0) ? "flat" : "weights");
        pace(GROUP_NEAR_FULL);
        run_window(name, lists[w], 1'b1, 26, tables[w]);
      end
      if (count < NearFullWindows) begin
        $error("near-full windows: %0d of %0d found in %0d draws", count, NearFullWindows,
               NearFullDraws);
        failed++;
      end
    endtask
  endclass

endpackage
