module tb_grow;
  import sar_pkg::*;
  import tb_grow_ref_pkg::*;

  localparam longint unsigned MaxCycles = 3_000_000;
  localparam int unsigned WindowCycles = 200_000;
  localparam int unsigned AbortIdleCycles = 16;
  localparam int unsigned ReportedMismatches = 8;
  // a failure below this store count is reported as an error
  localparam int unsigned FailFloor = 768;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  weight_t weights[EdgeClasses];
  int unsigned stall_percent = 0;
  int unsigned max_latency = 1;

  int unsigned windows = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  bit fail_seen = 1'b0;
  int unsigned rewalks = 0;
  int unsigned freezes = 0;
  int unsigned unfreezes = 0;
  int unsigned dormant = 0;
  longint unsigned state_cycles[16];
  bit timing = 1'b0;
  int unsigned peak_used = 0;
  bit done_seen = 1'b0;
  longint unsigned total_steps = 0;
  longint unsigned total_grow_cycles = 0;
  int unsigned dealt[Lanes];
  int unsigned deal_spread = 0;
  int unsigned deal_spread_max = 0;
  uf_op_e sent_op[Lanes][1<<TagWidth];
  bit in_unions = 1'b0;
  bit reopened = 1'b0;
  int unsigned reopen_unfreezes = 0;
  int unsigned stray_unfreezes = 0;

  grow_ref model = new();

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles) begin
      $error("watchdog: %0d cycles without the end of the test", cycle);
      $finish;
    end
  end

  sar_ctrl_if ctrl ();
  sar_defect_if defects ();
  sar_vtx_if vtx ();
  sar_edge_if #(.PORTS(Lanes)) edges ();
  sar_uf_if #(.LANES(Lanes)) uf ();

  sar_grow u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.grow),
      .defects(defects.sink),
      .vtx(vtx.client),
      .edges(edges.client),
      .uf(uf.client)
  );

  tb_grow_uf u_uf (
      .clk(clk),
      .rst_n(rst_n),
      .abort(ctrl.abort),
      .clear(ctrl.clear),
      .stall_percent(stall_percent),
      .max_latency(max_latency),
      .lanes(uf.server)
  );

  tb_grow_graph u_graph (
      .clk(clk),
      .rst_n(rst_n),
      .abort(ctrl.abort),
      .clear(ctrl.clear),
      .top_open(ctrl.top_open),
      .last_round(ctrl.last_round),
      .weights(weights),
      .stall_percent(stall_percent),
      .max_latency(max_latency),
      .vtx(vtx.server),
      .edges(edges.server)
  );

  always @(posedge clk) begin
    int unsigned used;
    used = 0;
    used += int'(u_dut.g_lane[0].u_lane.u_walk.bump_q) - int'(u_dut.g_lane[0].u_lane.u_walk.stack_q);
    used += int'(u_dut.g_lane[1].u_lane.u_walk.bump_q) - int'(u_dut.g_lane[1].u_lane.u_walk.stack_q);
    used += int'(u_dut.g_lane[2].u_lane.u_walk.bump_q) - int'(u_dut.g_lane[2].u_lane.u_walk.stack_q);
    used += int'(u_dut.g_lane[3].u_lane.u_walk.bump_q) - int'(u_dut.g_lane[3].u_lane.u_walk.stack_q);
    if (used > peak_used) peak_used <= used;
    if (u_dut.take_q && u_dut.take_lists_q[sar_grow_pkg::ListFrozen]) rewalks++;
    for (int i = 0; i < Lanes; i++) begin
      if (edges.req_valid[i] && edges.req_ready[i]) begin
        if (edges.req_op[i] == EDGE_WRITE && edges.req_wdata[i].frozen) freezes++;
        if (edges.req_op[i] == EDGE_UNFREEZE) unfreezes++;
      end
    end
    if (u_dut.g_lane[0].u_lane.u_walk.link_valid_q &&
        u_dut.g_lane[0].u_lane.u_walk.link_target_q == sar_grow_pkg::ListDormant) begin
      dormant++;
    end
    if (timing) state_cycles[u_dut.state_q]++;
    if (ctrl.fail_edge === 1'b1) begin
      fail_seen <= 1'b1;
    end
    if (ctrl.grow_done === 1'b1) begin
      done_seen <= 1'b1;
    end
  end

  // Each lane holds a quarter of the store, so the edges of the responses are dealt to the lanes
  // in turn and no lane may run more than one edge ahead of another.
  always @(posedge clk) begin
    int unsigned most;
    int unsigned least;
    if (ctrl.clear === 1'b1) begin
      foreach (dealt[i]) dealt[i] = 0;
    end else begin
      foreach (dealt[i]) begin
        if (u_dut.lane_insert_valid[i] === 1'b1) dealt[i]++;
      end
    end
    most  = dealt[0];
    least = dealt[0];
    foreach (dealt[i]) begin
      if (dealt[i] > most) most = dealt[i];
      if (dealt[i] < least) least = dealt[i];
    end
    if (most - least > deal_spread) deal_spread = most - least;
  end

  // A union of an active cluster with an inactive one of two or more vertices reopens that
  // cluster, and only then are the frozen and dormant lists walked again, in the next step.
  // Walking them in every step would only add cycles, so an unfreeze in any other step is an
  // error.
  function automatic bit reopens(uf_rsp_t rsp);
    bit active_new;
    bit active_a;
    bit active_b;
    active_new = rsp.new_rec.parity && !rsp.new_rec.boundary;
    active_a   = rsp.root_rec_a.parity && !rsp.root_rec_a.boundary;
    active_b   = rsp.root_rec_b.parity && !rsp.root_rec_b.boundary;
    if (rsp.same || rsp.root_b == vertex_t'(BoundaryVertex)) return 1'b0;
    return active_new && ((!active_a && rsp.root_rec_a.size > 1) ||
                          (!active_b && rsp.root_rec_b.size > 1));
  endfunction

  always @(posedge clk) begin
    if (!rst_n || ctrl.clear === 1'b1) begin
      in_unions = 1'b0;
      reopened  = 1'b0;
    end else begin
      for (int i = 0; i < Lanes; i++) begin
        if (uf.rsp_valid[i] === 1'b1 && sent_op[i][uf.rsp_tag[i]] == UF_UNITE) begin
          if (reopens(uf.rsp[i])) reopened = 1'b1;
        end
      end
      for (int i = 0; i < Lanes; i++) begin
        if (uf.req_valid[i] === 1'b1 && uf.req_ready[i] === 1'b1) begin
          sent_op[i][uf.req_tag[i]] = uf.req_op[i];
          if (uf.req_op[i] == UF_FIND) in_unions = 1'b0;
          if (uf.req_op[i] == UF_UNITE && !in_unions) begin
            in_unions = 1'b1;
            reopened  = 1'b0;
          end
        end
        if (edges.req_valid[i] === 1'b1 && edges.req_ready[i] === 1'b1 &&
            edges.req_op[i] == EDGE_UNFREEZE) begin
          if (reopened) reopen_unfreezes++;
          else stray_unfreezes++;
        end
      end
    end
  end

  function automatic int unsigned checker_failures();
    int unsigned count;
    count = u_dut.u_grow_chk.failures;
    count += u_dut.g_lane[0].u_lane.u_lane_chk.failures;
    count += u_dut.g_lane[1].u_lane.u_lane_chk.failures;
    count += u_dut.g_lane[2].u_lane.u_lane_chk.failures;
    count += u_dut.g_lane[3].u_lane.u_lane_chk.failures;
    count += u_dut.g_lane[0].u_lane.u_walk.u_walk_chk.failures;
    count += u_dut.g_lane[1].u_lane.u_walk.u_walk_chk.failures;
    count += u_dut.g_lane[2].u_lane.u_walk.u_walk_chk.failures;
    count += u_dut.g_lane[3].u_lane.u_walk.u_walk_chk.failures;
    return count;
  endfunction

  function automatic coord_t coord_of(int v);
    coord_t c;
    c.round = round_t'(v / 84);
    c.row   = 4'((v % 84) / 6);
    c.slot  = 3'(v % 6);
    return c;
  endfunction

  task automatic pulse(ref logic signal);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // random defects in the window's rounds, in ascending vertex order
  function automatic void random_defects(int rounds, int per_mille, ref int list[$]);
    list.delete();
    for (int v = 0; v < 84 * rounds; v++) begin
      if ($urandom_range(999) < per_mille) list.push_back(v);
    end
  endfunction

  // defects of random edge errors, each edge flipped with probability per_100k / 100000
  function automatic void sampled_defects(int rounds, bit top_open, int per_100k, ref int list[$]);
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

  function automatic void set_weights(int table_in[8]);
    for (int k = 0; k < 8; k++) weights[k] = weight_t'(table_in[k]);
  endfunction

  function automatic int compare_grown();
    int mismatches;
    mismatches = 0;
    for (int e = 0; e < EdgeCount; e++) begin
      if (u_graph.state[e].grown !== model.grown[e]) begin
        mismatches++;
        if (mismatches <= ReportedMismatches) begin
          $display("  edge %0d: grown %b, expected %b", e, u_graph.state[e].grown, model.grown[e]);
        end
      end
    end
    return mismatches;
  endfunction

  function automatic int compare_partition();
    int mismatches;
    int to_model[int];
    int to_dut[int];
    int dut_root;
    int ref_root;
    mismatches = 0;
    for (int v = 0; v < VertexCount; v++) begin
      if (u_uf.rec[v].clustered !== model.clustered[v]) begin
        mismatches++;
        if (mismatches <= ReportedMismatches) begin
          $display("  vertex %0d: clustered %b, expected %b", v, u_uf.rec[v].clustered,
                   model.clustered[v]);
        end
        continue;
      end
      if (!model.clustered[v]) continue;
      dut_root = int'(u_uf.find(vertex_t'(v)));
      ref_root = model.root(v);
      if (!to_model.exists(dut_root)) to_model[dut_root] = ref_root;
      if (!to_dut.exists(ref_root)) to_dut[ref_root] = dut_root;
      if (to_model[dut_root] != ref_root || to_dut[ref_root] != dut_root) begin
        mismatches++;
        if (mismatches <= ReportedMismatches) begin
          $display("  vertex %0d: in the cluster of %0d, expected with %0d", v, dut_root, ref_root);
        end
      end
    end
    foreach (to_model[r]) begin
      if (int'(u_uf.rec[r].size) != model.size[to_model[r]] ||
          u_uf.rec[r].parity !== model.parity[to_model[r]] ||
          u_uf.rec[r].boundary !== model.touches[to_model[r]]) begin
        mismatches++;
        if (mismatches <= ReportedMismatches) begin
          $display("  cluster %0d: size %0d parity %b boundary %b, expected %0d %b %b", r,
                   u_uf.rec[r].size, u_uf.rec[r].parity, u_uf.rec[r].boundary,
                   model.size[to_model[r]], model.parity[to_model[r]], model.touches[to_model[r]]);
        end
      end
    end
    return mismatches;
  endfunction

  task automatic wait_idle(string name, output bit ok);
    int unsigned waited;
    waited = 0;
    ok = 1'b1;
    while (ctrl.grow_idle !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > AbortIdleCycles) begin
        $error("%s: grow_idle %0d cycles after abort", name, waited);
        ok = 1'b0;
        break;
      end
    end
  endtask

  task automatic end_window();
    ctrl.phase = PHASE_CLEAR;
    pulse(ctrl.clear);
    ctrl.phase = PHASE_IDLE;
    repeat (2) @(negedge clk);
  endtask

  // one window: seed, grow, compare with the model; abort_at >= 0 aborts growth after that many
  // cycles instead
  task automatic run_window(string name, int list[$], bit top_open, int rounds, int table_in[8],
                            int abort_at = -1, bit must_fail = 1'b0, int must_grow = -1);
    bit ok;
    bit timed_out;
    int unsigned waited;
    longint unsigned seed_start;
    longint unsigned grow_start;
    longint unsigned grow_cycles;
    int mismatches;
    int unsigned assertions;
    string verdict;

    windows++;
    ok = 1'b1;
    peak_used = 0;
    deal_spread = 0;
    stray_unfreezes = 0;
    assertions = checker_failures();
    timed_out = 1'b0;
    set_weights(table_in);
    model.build(rounds, top_open);
    model.run(list, table_in);

    @(negedge clk);
    fail_seen = 1'b0;
    done_seen = 1'b0;
    ctrl.top_open = top_open;
    ctrl.last_round = round_t'(rounds - 1);
    ctrl.phase = PHASE_SEED;
    pulse(ctrl.open);
    seed_start = cycle;
    grow_start = cycle;

    // seeding
    foreach (list[d]) begin
      repeat ($urandom_range(2)) @(negedge clk);
      defects.valid  = 1'b1;
      defects.vertex = coord_of(list[d]);
      while (defects.ready !== 1'b1) @(negedge clk);
      @(negedge clk);
      defects.valid = 1'b0;
    end
    ctrl.extract_done = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (ctrl.seed_idle !== 1'b1 && !fail_seen && waited < WindowCycles);

    // growth
    if (!fail_seen) begin
      ctrl.phase = PHASE_GROW;
      grow_start = cycle;
      pulse(ctrl.grow_start);
      waited = 0;
      while (!done_seen && !fail_seen) begin
        @(negedge clk);
        waited++;
        if (abort_at >= 0 && waited == abort_at) break;
        if (waited > WindowCycles) begin
          timed_out = 1'b1;
          break;
        end
      end
    end
    grow_cycles = cycle - grow_start;
    ctrl.extract_done = 1'b0;

    if (timed_out) begin
      $error("%s: growth did not end within %0d cycles", name, WindowCycles);
      ok = 1'b0;
      verdict = "timed out";
    end else if (abort_at >= 0 || fail_seen) begin
      pulse(ctrl.abort);
      wait_idle(name, ok);
      if (abort_at >= 0) begin
        verdict = done_seen ? "ended before the abort" : "aborted";
        if (done_seen) begin
          $error("%s: growth ended before the abort at %0d cycles", name, abort_at);
          ok = 1'b0;
        end
      end else if (model.must_fail) begin
        verdict = "store overflow, as required";
      end else if (model.max_live >= FailFloor) begin
        verdict = $sformatf("store overflow at a count of %0d", model.max_live);
      end else begin
        $error("%s: store overflow, but the count never exceeds %0d", name, model.max_live);
        ok = 1'b0;
        verdict = "unexpected overflow";
      end
    end else begin
      while (ctrl.grow_idle !== 1'b1) @(negedge clk);
      if (model.must_fail) begin
        $error("%s: the store count reaches %0d, but fail_edge was not raised", name,
               model.max_live);
        ok = 1'b0;
      end
      mismatches = compare_grown();
      if (mismatches != 0) begin
        $error("%s: %0d grown edges differ from the model", name, mismatches);
        ok = 1'b0;
      end
      mismatches = compare_partition();
      if (mismatches != 0) begin
        $error("%s: %0d differences in the partition", name, mismatches);
        ok = 1'b0;
      end
      if (must_grow >= 0 && (!model.grown[must_grow] || !u_graph.state[must_grow].grown)) begin
        $error("%s: edge %0d did not grow", name, must_grow);
        ok = 1'b0;
      end
      verdict = "matches";
      total_steps += model.steps;
      total_grow_cycles += grow_cycles;
    end
    if (must_fail && !fail_seen) begin
      $error("%s: fail_edge expected", name);
      ok = 1'b0;
    end
    if (deal_spread > 1) begin
      $error("%s: a lane got %0d more edges than another", name, deal_spread);
      ok = 1'b0;
    end
    if (deal_spread > deal_spread_max) deal_spread_max = deal_spread;
    if (stray_unfreezes != 0) begin
      $error("%s: %0d edges unfrozen in steps that follow no reopening union", name,
             stray_unfreezes);
      ok = 1'b0;
    end
    if (u_uf.errors != 0 || u_graph.errors != 0) begin
      ok = 1'b0;
    end
    if (checker_failures() != assertions) begin
      $error("%s: %0d assertion failures", name, checker_failures() - assertions);
      ok = 1'b0;
    end

    $display("%-26s defects %4d steps %3d store %4d held %4d seed %5d grow %6d  %s", name,
             list.size(), model.steps, model.max_live, peak_used, grow_start - seed_start,
             grow_cycles, verdict);
    if (ok) passed++;
    else failed++;
    u_uf.errors = 0;
    u_graph.errors = 0;
    end_window();
  endtask

  int flat[8] = '{8, 8, 8, 8, 8, 8, 8, 8};
  int review[8] = '{4, 4, 4, 4, 6, 6, 6, 8};
  int extremes[8] = '{0, 15, 3, 15, 0, 7, 15, 1};
  int list[$];
  int table_random[8];
  int a;
  int b;
  int c;

  initial begin
    ctrl.phase = PHASE_IDLE;
    ctrl.open = 1'b0;
    ctrl.grow_start = 1'b0;
    ctrl.peel_start = 1'b0;
    ctrl.abort = 1'b0;
    ctrl.clear = 1'b0;
    ctrl.top_open = 1'b1;
    ctrl.last_round = round_t'(25);
    ctrl.extract_done = 1'b0;
    defects.valid = 1'b0;
    defects.vertex = '0;
    set_weights(flat);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // empty window
    list.delete();
    run_window("empty", list, 1'b1, 26, flat);

    // the design review's case: a and b spacelike neighbours, c two rounds above a
    a = 84 * 5 + 6 * 6 + 2;
    b = 84 * 5 + 6 * 7 + 2;
    c = 84 * 7 + 6 * 6 + 2;
    list = '{a, b, c};
    stall_percent = 20;
    max_latency = 5;
    run_window("frozen edge revived", list, 1'b1, 26, review, -1, 1'b0, RoundEdges * 5 + 169 + 38);

    // sampled errors at several rates, equal and random weights
    for (int w = 0; w < 16; w++) begin
      int rate;
      bit top_open;
      int rounds;
      rate = (w % 4 == 0) ? 100 : (w % 4 == 1) ? 300 : (w % 4 == 2) ? 600 : 1000;
      top_open = w % 3 != 2;
      rounds = top_open ? 26 : 14 + $urandom_range(12);
      stall_percent = $urandom_range(40);
      max_latency = 1 + $urandom_range(7);
      sampled_defects(rounds, top_open, rate, list);
      if (w < 8) begin
        run_window($sformatf("errors %0d/100k flat", rate), list, top_open, rounds, flat);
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
      stall_percent = $urandom_range(30);
      max_latency = 1 + $urandom_range(5);
      random_defects(26, per_mille, list);
      run_window($sformatf("defects %0d/1000", per_mille), list, 1'b1, 26, flat);
    end

    // weights 0 and 15
    stall_percent = 10;
    max_latency   = 3;
    sampled_defects(26, 1'b1, 300, list);
    run_window("weights 0 and 15", list, 1'b1, 26, extremes);

    // final windows with a closed top
    foreach (review[k]) begin
      static int sizes[5] = '{1, 5, 14, 20, 26};
      if (k >= 5) break;
      sampled_defects(sizes[k], 1'b0, 300, list);
      run_window($sformatf("final, %0d rounds", sizes[k]), list, 1'b0, sizes[k], flat);
    end

    // quick stand-ins, for cycle counts
    stall_percent = 0;
    max_latency = 2;
    timing = 1'b1;
    for (int w = 0; w < 6; w++) begin
      sampled_defects(26, 1'b1, 100, list);
      if (w < 3) run_window("timing 100/100k flat", list, 1'b1, 26, flat);
      else run_window("timing 100/100k 4-6-6", list, 1'b1, 26, review);
    end
    timing = 1'b0;
    $display("timing windows: cycles by state %p", state_cycles);

    // scattered defects overflow the store
    stall_percent = 0;
    max_latency   = 2;
    random_defects(26, 110, list);
    run_window("store overflow", list, 1'b1, 26, flat, -1, 1'b1);

    // abort in mid-growth, then a window that must see a clean state
    stall_percent = 20;
    max_latency   = 4;
    sampled_defects(26, 1'b1, 300, list);
    run_window("abort in growth", list, 1'b1, 26, flat, 150);
    sampled_defects(26, 1'b1, 300, list);
    run_window("after abort", list, 1'b1, 26, flat);

    $display("tb_grow: %0d windows, %0d passed, %0d failed; %0d steps in %0d growth cycles",
             windows, passed, failed, total_steps, total_grow_cycles);
    $display("tb_grow: %0d re-walks, %0d edges frozen, %0d unfrozen, %0d dormant in lane 0",
             rewalks, freezes, unfreezes, dormant);
    $display("tb_grow: edges dealt to the lanes in turn, largest lead %0d edge", deal_spread_max);
    $display("tb_grow: frozen list walked only after a reopening union, %0d unfreezes checked",
             reopen_unfreezes);
    if (failed != 0) begin
      $error("tb_grow: FAIL");
    end else begin
      $display("tb_grow: PASS");
    end
    $finish;
  end

endmodule
