module tb_grow;
  import sar_pkg::*;
  import tb_grow_ref_pkg::*;
  import tb_grow_check_pkg::*;

  localparam longint unsigned MaxCycles = 3_000_000;
  localparam int unsigned WindowCycles = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  weight_t weights[EdgeClasses];
  int unsigned stall_percent = 0;
  int unsigned max_latency = 1;

  bit fail_seen = 1'b0;
  int unsigned rewalks = 0;
  int unsigned freezes = 0;
  int unsigned unfreezes = 0;
  int unsigned dormant = 0;
  longint unsigned state_cycles[16];
  bit timing = 1'b0;
  int unsigned peak_used = 0;
  bit done_seen = 1'b0;
  int unsigned dealt[Lanes];
  bit lane_short;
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

  // The edges of the responses are dealt to the lanes in turn, so while every lane has an
  // unclaimed entry no lane may run more than one edge ahead of another. Once a lane has claimed
  // all of its entries it is passed over, and the counts are no longer compared.
  always @(posedge clk) begin
    int unsigned most;
    int unsigned least;
    if (ctrl.clear === 1'b1) begin
      foreach (dealt[i]) dealt[i] = 0;
      lane_short = 1'b0;
    end else begin
      if (u_dut.lane_room !== '1) lane_short = 1'b1;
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
    if (!lane_short && most - least > deal_spread) deal_spread = most - least;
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

  task automatic pulse(ref logic signal);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  function automatic void set_weights(int table_in[8]);
    for (int k = 0; k < 8; k++) weights[k] = weight_t'(table_in[k]);
  endfunction

  function automatic void set_pace(int unsigned stall, int unsigned latency);
    stall_percent = stall;
    max_latency   = latency;
  endfunction

  // the window list, with the stand-ins paced by group
  class grow_windows extends window_check;
    function new(grow_ref model);
      super.new(model);
    endfunction

    task run_window(string name, int list[$], bit top_open, int rounds, int table_in[8],
                    int abort_at = -1, bit must_fail = 1'b0, int must_grow = -1);
      tb_grow.run_window(name, list, top_open, rounds, table_in, abort_at, must_fail, must_grow);
    endtask

    function void pace(group_e group);
      // report the timing windows once they are over
      if (timing && group != GROUP_TIMING) begin
        $display("timing windows: cycles by state %p", state_cycles);
      end
      timing = group == GROUP_TIMING;

      unique case (group)
        GROUP_EMPTY: set_pace(0, 1);
        GROUP_REVIEW: set_pace(20, 5);
        GROUP_ERRORS: begin
          stall_percent = $urandom_range(40);
          max_latency   = 1 + $urandom_range(7);
        end
        GROUP_DEFECTS, GROUP_NEAR_FULL: begin
          stall_percent = $urandom_range(30);
          max_latency   = 1 + $urandom_range(5);
        end
        GROUP_EXTREME, GROUP_FINAL, GROUP_STORE: set_pace(10, 3);
        // quick stand-ins, for cycle counts
        GROUP_TIMING, GROUP_OVERFLOW: set_pace(0, 2);
        GROUP_ABORT: set_pace(20, 4);
      endcase
    endfunction
  endclass

  grow_windows check = new(model);

  function automatic int compare_grown();
    int mismatches;
    mismatches = 0;
    for (int e = 0; e < EdgeCount; e++) begin
      if (u_graph.state[e].grown !== model.grown[e]) begin
        mismatch(mismatches, $sformatf(
                 "edge %0d: grown %b, expected %b", e, u_graph.state[e].grown, model.grown[e]));
      end
    end
    return mismatches;
  endfunction

  function automatic int compare_partition();
    int mismatches;
    int dut_root;
    int ref_root;
    mismatches = 0;
    check.clear_pairs();
    for (int v = 0; v < VertexCount; v++) begin
      if (u_uf.rec[v].clustered !== model.clustered[v]) begin
        mismatch(
            mismatches, $sformatf(
            "vertex %0d: clustered %b, expected %b", v, u_uf.rec[v].clustered, model.clustered[v]));
        continue;
      end
      if (!model.clustered[v]) continue;
      dut_root = int'(u_uf.find(vertex_t'(v)));
      ref_root = model.root(v);
      void'(check.same_cluster(v, dut_root, ref_root, mismatches));
    end
    foreach (check.to_model[r]) begin
      ref_root = check.to_model[r];
      if (int'(u_uf.rec[r].size) != model.size[ref_root] ||
          u_uf.rec[r].parity !== model.parity[ref_root] ||
          u_uf.rec[r].boundary !== model.touches[ref_root]) begin
        mismatch(mismatches, $sformatf(
                 "cluster %0d: size %0d parity %b boundary %b, expected %0d %b %b",
                 r,
                 u_uf.rec[r].size,
                 u_uf.rec[r].parity,
                 u_uf.rec[r].boundary,
                 model.size[ref_root],
                 model.parity[ref_root],
                 model.touches[ref_root]
                 ));
      end
    end
    return mismatches;
  endfunction

  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while (ctrl.grow_idle !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > AbortIdleCycles) begin
        check.fail($sformatf("grow_idle %0d cycles after abort", waited));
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
    bit timed_out;
    int unsigned waited;
    longint unsigned seed_start;
    longint unsigned grow_start;
    longint unsigned grow_cycles;
    int mismatches;
    int unsigned assertions;
    string verdict;

    peak_used = 0;
    deal_spread = 0;
    stray_unfreezes = 0;
    assertions = checker_failures();
    timed_out = 1'b0;
    set_weights(table_in);
    check.open_window(name, list, top_open, rounds, table_in);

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
      check.fail($sformatf("growth did not end within %0d cycles", WindowCycles));
      verdict = "timed out";
    end else if (abort_at >= 0 || fail_seen) begin
      pulse(ctrl.abort);
      wait_idle();
      if (abort_at >= 0) begin
        verdict = done_seen ? "ended before the abort" : "aborted";
        if (done_seen) begin
          check.fail($sformatf("growth ended before the abort at %0d cycles", abort_at));
        end
      end else begin
        verdict = check.overflow_verdict();
      end
    end else begin
      while (ctrl.grow_idle !== 1'b1) @(negedge clk);
      check.finished_growth(grow_cycles);
      mismatches = compare_grown();
      if (mismatches != 0) begin
        check.fail($sformatf("%0d grown edges differ from the model", mismatches));
      end
      mismatches = compare_partition();
      if (mismatches != 0) check.fail($sformatf("%0d differences in the partition", mismatches));
      if (must_grow >= 0 && (!model.grown[must_grow] || !u_graph.state[must_grow].grown)) begin
        check.fail($sformatf("edge %0d did not grow", must_grow));
      end
      verdict = "matches";
    end
    if (must_fail && !fail_seen) check.fail("fail_edge expected");
    if (deal_spread > 1) begin
      check.fail($sformatf("a lane got %0d more edges than another", deal_spread));
    end
    if (deal_spread > deal_spread_max) deal_spread_max = deal_spread;
    if (stray_unfreezes != 0) begin
      check.fail($sformatf(
                 "%0d edges unfrozen in steps that follow no reopening union", stray_unfreezes));
    end
    if (u_uf.errors != 0 || u_graph.errors != 0) check.ok = 1'b0;
    if (checker_failures() != assertions) begin
      check.fail($sformatf("%0d assertion failures", checker_failures() - assertions));
    end

    $display("%-26s defects %4d steps %3d store %4d bound %4d held %4d seed %5d grow %6d  %s",
             name, list.size(), model.steps, model.max_live, model.store_bound, peak_used,
             grow_start - seed_start, grow_cycles, verdict);
    check.close_window();
    u_uf.errors = 0;
    u_graph.errors = 0;
    end_window();
  endtask

  initial begin
    idle_ctrl(ctrl);
    defects.valid  = 1'b0;
    defects.vertex = '0;
    set_weights(WeightsFlat);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check.run_windows();

    $display("tb_grow: %0d windows, %0d passed, %0d failed; %0d steps in %0d growth cycles",
             check.windows, check.passed, check.failed, check.total_steps, check.total_grow_cycles);
    $display("tb_grow: %0d re-walks, %0d edges frozen, %0d unfrozen, %0d dormant in lane 0",
             rewalks, freezes, unfreezes, dormant);
    $display("tb_grow: edges dealt to the lanes in turn, largest lead %0d edge", deal_spread_max);
    $display("tb_grow: frozen list walked only after a reopening union, %0d unfreezes checked",
             reopen_unfreezes);
    if (check.failed != 0) begin
      $error("tb_grow: FAIL");
    end else begin
      $display("tb_grow: PASS");
    end
    $finish;
  end

endmodule
