module tb_core;
  import sar_pkg::*;
  import tb_grow_ref_pkg::*;
  import tb_grow_check_pkg::*;

  localparam longint unsigned MaxCycles = 6_000_000;
  localparam longint unsigned CyclesPerExtra = 40_000;
  localparam int unsigned PhaseCycles = 200_000;
  localparam int unsigned TagCount = 1 << TagWidth;
  localparam int unsigned FindsInFlight = 32;
  localparam int unsigned QueriesInFlight = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  // fail_edge and grow_done as the sequencer would latch them
  bit fail_seen = 1'b0;
  bit done_seen = 1'b0;
  longint unsigned done_cycle = 0;

  grow_ref model = new();

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles + CyclesPerExtra * extra) begin
      $error("tb_core: watchdog, %0d cycles without the end of the test", cycle);
      $finish;
    end
  end

  sar_ctrl_if ctrl ();
  sar_csr_if csr ();
  sar_defect_if defects ();
  sar_vtx_if grow_vtx ();
  sar_vtx_if peel_vtx ();
  sar_edge_if #(.PORTS(Lanes)) grow_edge ();
  sar_uf_if #(.LANES(Lanes)) grow_uf ();
  sar_uf_if #(.LANES(Contexts)) peel_uf ();

  sar_graph u_graph (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.graph),
      .csr(csr.graph),
      .grow_vtx(grow_vtx.server),
      .peel_vtx(peel_vtx.server),
      .grow_edge(grow_edge.server)
  );

  sar_grow u_grow (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.grow),
      .defects(defects.sink),
      .vtx(grow_vtx.client),
      .edges(grow_edge.client),
      .uf(grow_uf.client)
  );

  sar_uf u_uf (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.uf),
      .grow_lanes(grow_uf.server),
      .peel_lanes(peel_uf.server)
  );

  always @(negedge clk) begin
    if (ctrl.fail_edge === 1'b1) fail_seen <= 1'b1;
    if (ctrl.grow_done === 1'b1 && !done_seen) begin
      done_seen  <= 1'b1;
      done_cycle <= cycle;
    end
  end

  function automatic int unsigned checker_failures();
    int unsigned count;
    count = u_grow.u_grow_chk.failures;
    count += u_grow.g_lane[0].u_lane.u_lane_chk.failures;
    count += u_grow.g_lane[1].u_lane.u_lane_chk.failures;
    count += u_grow.g_lane[2].u_lane.u_lane_chk.failures;
    count += u_grow.g_lane[3].u_lane.u_lane_chk.failures;
    count += u_grow.g_lane[0].u_lane.u_walk.u_walk_chk.failures;
    count += u_grow.g_lane[1].u_lane.u_walk.u_walk_chk.failures;
    count += u_grow.g_lane[2].u_lane.u_walk.u_walk_chk.failures;
    count += u_grow.g_lane[3].u_lane.u_walk.u_walk_chk.failures;
    count += u_uf.u_chk.failures;
    count += u_graph.u_chk.failures;
    return count;
  endfunction

  function automatic int vertex_of(coord_t c);
    return RoundChecks * int'(c.round) + 6 * int'(c.row) + int'(c.slot);
  endfunction

  // edge address 337t + k from the reference, independent of the package
  function automatic int address_of(edge_ref_t e);
    int k;
    unique case (e.kind)
      EDGE_SPACE: k = 13 * int'(e.row) + int'(e.col);
      EDGE_TIME: k = 169 + 6 * int'(e.row) + int'(e.col);
      default: k = 253 + 6 * int'(e.row) + int'(e.col);
    endcase
    return RoundEdges * int'(e.round) + k;
  endfunction

  function automatic weight_table_t pack_weights(int table_in[8]);
    weight_table_t packed_table;
    for (int k = 0; k < EdgeClasses; k++) begin
      packed_table[k*WeightWidth+:WeightWidth] = weight_t'(table_in[k]);
    end
    return packed_table;
  endfunction

  // the window list, run through this bench's window task
  class core_windows extends window_check;
    function new(grow_ref model);
      super.new(model);
    endfunction

    task run_window(string name, int list[$], bit top_open, int rounds, int table_in[8],
                    int abort_at = -1, bit must_fail = 1'b0, int must_grow = -1);
      tb_core.run_window(name, list, top_open, rounds, table_in, abort_at, must_fail, must_grow);
    endtask
  endclass

  core_windows check = new(model);

  // result of the peel-side reads
  uf_rsp_t found[VertexCount];
  bit found_valid[VertexCount];
  vertex_t open_vertex[Contexts][TagCount];
  bit open_tag[Contexts][TagCount];
  int unsigned open_count[Contexts];
  int read_errors;

  bit seen_edge[EdgeCount];
  bit seen_grown[EdgeCount];
  bit seen_stored[EdgeCount];
  coord_t query_fifo[$];
  tag_t query_tags[$];

  function automatic void read_error(string text);
    mismatch(read_errors, text);
  endfunction

  // root-table responses, taken in the cycle they arrive
  always @(negedge clk) begin
    for (int l = 0; l < Contexts; l++) begin
      if (peel_uf.rsp_valid[l] === 1'b1) begin
        if (!open_tag[l][peel_uf.rsp_tag[l]]) begin
          read_error($sformatf(
                     "find response on lane %0d with tag %0d not open", l, peel_uf.rsp_tag[l]));
        end else begin
          found[open_vertex[l][peel_uf.rsp_tag[l]]] = peel_uf.rsp[l];
          found_valid[open_vertex[l][peel_uf.rsp_tag[l]]] = 1'b1;
          open_tag[l][peel_uf.rsp_tag[l]] = 1'b0;
          open_count[l]--;
        end
      end
    end
  end

  // incident-edge responses, in request order
  always @(negedge clk) begin
    coord_t vertex;
    tag_t tag;
    int here;
    int address;
    int other;
    int slots;
    int last_address;
    if (peel_vtx.rsp_valid === 1'b1) begin
      if (query_fifo.size() == 0) begin
        read_error("incident response without a query");
      end else begin
        vertex = query_fifo.pop_front();
        tag = query_tags.pop_front();
        here = vertex_of(vertex);
        if (peel_vtx.rsp_tag !== tag) begin
          read_error($sformatf("incident response tag %0d, expected %0d", peel_vtx.rsp_tag, tag));
        end
        slots = 0;
        last_address = -1;
        for (int k = 0; k < IncidentSlots; k++) begin
          if (peel_vtx.rsp_edges[k].valid !== 1'b1) continue;
          slots++;
          address = address_of(peel_vtx.rsp_edges[k].edge_ref);
          other = peel_vtx.rsp_edges[k].other_boundary ? Boundary :
              vertex_of(peel_vtx.rsp_edges[k].other);
          if (address <= last_address || address >= EdgeCount || !model.present[address]) begin
            read_error(
                $sformatf(
                "vertex %0d: slot %0d holds edge %0d out of order or absent", here, k, address));
            continue;
          end
          last_address = address;
          if (!((model.end_a[address] == here && model.end_b[address] == other) ||
                (model.end_b[address] == here && model.end_a[address] == other))) begin
            read_error($sformatf(
                       "vertex %0d: edge %0d leads to %0d, expected %0d to %0d",
                       here,
                       address,
                       other,
                       model.end_a[address],
                       model.end_b[address]
                       ));
          end
          if (seen_edge[address] && seen_grown[address] !== peel_vtx.rsp_edges[k].state.grown) begin
            read_error($sformatf(
                       "edge %0d reads grown %b and %b from its two ends",
                       address,
                       seen_grown[address],
                       peel_vtx.rsp_edges[k].state.grown
                       ));
          end
          seen_edge[address]   = 1'b1;
          seen_grown[address]  = peel_vtx.rsp_edges[k].state.grown;
          seen_stored[address] = peel_vtx.rsp_edges[k].state.stored;
        end
        if (here < VertexCount && slots != model.incident[here].size()) begin
          read_error($sformatf(
                     "vertex %0d: %0d incident edges, expected %0d",
                     here,
                     slots,
                     model.incident[here].size()
                     ));
        end
      end
    end
  end

  // UF_FIND on every vertex of the table through one peel lane
  task automatic find_lane(int lane);
    tag_t tag;
    tag = '0;
    for (int v = lane; v < VertexCount; v += Contexts) begin
      while (open_count[lane] >= FindsInFlight || open_tag[lane][tag]) @(negedge clk);
      peel_uf.req_valid[lane] = 1'b1;
      peel_uf.req_op[lane] = UF_FIND;
      peel_uf.req_a[lane] = vertex_t'(v);
      peel_uf.req_b[lane] = vertex_t'(v);
      peel_uf.req_tag[lane] = tag;
      while (peel_uf.req_ready[lane] !== 1'b1) @(negedge clk);
      open_vertex[lane][tag] = vertex_t'(v);
      open_tag[lane][tag] = 1'b1;
      open_count[lane]++;
      @(negedge clk);
      peel_uf.req_valid[lane] = 1'b0;
      tag = tag + 1'b1;
    end
  endtask

  // incident query without expand on every check vertex of the window
  task automatic query_all(int rounds);
    tag_t tag;
    tag = '0;
    for (int v = 0; v < RoundChecks * rounds; v++) begin
      while (query_fifo.size() >= QueriesInFlight) @(negedge clk);
      peel_vtx.req_valid  = 1'b1;
      peel_vtx.req_vertex = coord_of(v);
      peel_vtx.req_expand = 1'b0;
      peel_vtx.req_tag    = tag;
      while (peel_vtx.req_ready !== 1'b1) @(negedge clk);
      query_fifo.push_back(coord_of(v));
      query_tags.push_back(tag);
      @(negedge clk);
      peel_vtx.req_valid = 1'b0;
      tag = tag + 1'b1;
    end
  endtask

  task automatic read_result(int rounds);
    int unsigned waited;
    read_errors = 0;
    for (int v = 0; v < VertexCount; v++) found_valid[v] = 1'b0;
    for (int e = 0; e < EdgeCount; e++) begin
      seen_edge[e]   = 1'b0;
      seen_grown[e]  = 1'b0;
      seen_stored[e] = 1'b0;
    end
    fork
      find_lane(0);
      find_lane(1);
      find_lane(2);
      find_lane(3);
      query_all(rounds);
    join
    waited = 0;
    while ((open_count.sum() != 0 || query_fifo.size() != 0) && waited < PhaseCycles) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= PhaseCycles) read_error("peel-side reads did not complete");
  endtask

  function automatic int compare_grown();
    int mismatches;
    mismatches = 0;
    for (int e = 0; e < EdgeCount; e++) begin
      if (!model.present[e]) continue;
      if (!seen_edge[e]) begin
        mismatch(mismatches, $sformatf("edge %0d: never reported", e));
      end else if (seen_grown[e] !== model.grown[e]) begin
        mismatch(mismatches, $sformatf(
                 "edge %0d (%0d to %0d): grown %b, expected %b",
                 e,
                 model.end_a[e],
                 model.end_b[e],
                 seen_grown[e],
                 model.grown[e]
                 ));
      end else if (seen_grown[e] && !seen_stored[e]) begin
        mismatch(mismatches, $sformatf("edge %0d: grown but not stored", e));
      end
    end
    return mismatches;
  endfunction

  function automatic int compare_partition(ref bit defect[VertexCount]);
    int mismatches;
    int dut_root;
    int ref_root;
    uf_rec_t rec;
    mismatches = 0;
    check.clear_pairs();
    for (int v = 0; v < VertexCount; v++) begin
      if (!found_valid[v]) begin
        mismatch(mismatches, $sformatf("vertex %0d: no find response", v));
        continue;
      end
      if (found[v].self_a.clustered !== model.clustered[v] ||
          found[v].self_a.defect !== defect[v]) begin
        mismatch(mismatches, $sformatf(
                 "vertex %0d: clustered %b defect %b, expected %b %b",
                 v,
                 found[v].self_a.clustered,
                 found[v].self_a.defect,
                 model.clustered[v],
                 defect[v]
                 ));
        continue;
      end
      dut_root = int'(found[v].root_a);
      rec = found[v].root_rec_a;
      if (!model.clustered[v]) begin
        if (dut_root != v || rec.size != size_t'(1) || rec.parity || rec.boundary) begin
          mismatch(mismatches, $sformatf(
                   "vertex %0d: unclustered, but root %0d size %0d parity %b boundary %b",
                   v,
                   dut_root,
                   rec.size,
                   rec.parity,
                   rec.boundary
                   ));
        end
        continue;
      end
      ref_root = model.root(v);
      if (!check.same_cluster(v, dut_root, ref_root, mismatches)) continue;
      if (int'(rec.size) != model.size[ref_root] || rec.parity !== model.parity[ref_root] ||
          rec.boundary !== model.touches[ref_root] || rec.parent != vertex_t'(dut_root)) begin
        mismatch(mismatches, $sformatf(
                 "vertex %0d: root %0d size %0d parity %b boundary %b, expected %0d %b %b",
                 v,
                 dut_root,
                 rec.size,
                 rec.parity,
                 rec.boundary,
                 model.size[ref_root],
                 model.parity[ref_root],
                 model.touches[ref_root]
                 ));
      end
    end
    return mismatches;
  endfunction

  // abort as the sequencer does it, then clear
  task automatic abort_window();
    int unsigned waited;
    ctrl.abort = 1'b1;
    defects.valid = 1'b0;
    @(negedge clk);
    ctrl.abort = 1'b0;
    waited = 1;
    while (!(ctrl.seed_idle === 1'b1 && ctrl.grow_idle === 1'b1 && ctrl.uf_idle === 1'b1 &&
             ctrl.graph_idle === 1'b1)) begin
      @(negedge clk);
      waited++;
      if (waited > AbortIdleCycles) begin
        check.fail($sformatf(
                   "not idle %0d cycles after abort (seed %b grow %b uf %b graph %b)",
                   waited,
                   ctrl.seed_idle,
                   ctrl.grow_idle,
                   ctrl.uf_idle,
                   ctrl.graph_idle
                   ));
        break;
      end
    end
    @(negedge clk);
    ctrl.phase = PHASE_CLEAR;
    ctrl.clear = 1'b1;
    @(negedge clk);
    ctrl.clear = 1'b0;
    ctrl.phase = PHASE_COMMIT;
    repeat (2) @(negedge clk);
    ctrl.phase = PHASE_IDLE;
    @(negedge clk);
  endtask

  task automatic end_window();
    ctrl.phase = PHASE_COMMIT;
    repeat (2) @(negedge clk);
    ctrl.phase = PHASE_CLEAR;
    ctrl.clear = 1'b1;
    @(negedge clk);
    ctrl.clear = 1'b0;
    ctrl.phase = PHASE_IDLE;
    repeat (2) @(negedge clk);
  endtask

  // waits at most PhaseCycles for a condition sampled in the middle of the cycle
  task automatic wait_engine(string what, ref bit stop, output bit timed_out, input int mode);
    int unsigned waited;
    bit ready;
    waited = 0;
    timed_out = 1'b0;
    forever begin
      unique case (mode)
        0:
        ready = ctrl.extract_done && ctrl.seed_idle === 1'b1 && ctrl.uf_idle === 1'b1 &&
            ctrl.graph_idle === 1'b1;
        1: ready = done_seen;
        default:
        ready = ctrl.grow_idle === 1'b1 && ctrl.uf_idle === 1'b1 && ctrl.graph_idle === 1'b1;
      endcase
      if (ready || stop) break;
      if (waited >= PhaseCycles) begin
        $error("waiting for %s: %0d cycles", what, waited);
        timed_out = 1'b1;
        break;
      end
      @(negedge clk);
      waited++;
    end
  endtask

  // one window as the sequencer and ingest drive it; abort_at >= 0 aborts growth after that many
  // cycles instead
  task automatic run_window(string name, int list[$], bit top_open, int rounds, int table_in[8],
                            int abort_at = -1, bit must_fail = 1'b0, int must_grow = -1);
    bit timed_out;
    bit defect[VertexCount];
    int unsigned assertions;
    int unsigned waited;
    int shape_at;
    int mismatches;
    longint unsigned seed_start;
    longint unsigned grow_start;
    string verdict;

    timed_out  = 1'b0;
    assertions = checker_failures();
    check.open_window(name, list, top_open, rounds, table_in);
    foreach (list[d]) defect[list[d]] = 1'b1;

    // a final window's shape arrives before its first defect of round K - 1
    shape_at = list.size();
    foreach (list[d]) begin
      if (list[d] >= RoundChecks * (rounds - 1)) begin
        shape_at = d;
        break;
      end
    end
    shape_at = top_open ? -1 : $urandom_range(shape_at);

    // open
    @(negedge clk);
    fail_seen = 1'b0;
    done_seen = 1'b0;
    ctrl.top_open = 1'b1;
    ctrl.last_round = round_t'(WindowRounds - 1);
    ctrl.phase = PHASE_SEED;
    ctrl.open = 1'b1;
    csr.apply = 1'b1;
    csr.shadow_weights = pack_weights(table_in);
    csr.weights_pending = 1'b1;
    seed_start = cycle;
    @(negedge clk);
    ctrl.open = 1'b0;
    csr.apply = 1'b0;
    csr.weights_pending = 1'b0;

    // seeding
    foreach (list[d]) begin
      if (fail_seen) break;
      if (d == shape_at) begin
        ctrl.top_open   = 1'b0;
        ctrl.last_round = round_t'(rounds - 1);
      end
      repeat ($urandom_range(2)) @(negedge clk);
      defects.valid  = 1'b1;
      defects.vertex = coord_of(list[d]);
      while (defects.ready !== 1'b1 && !fail_seen) @(negedge clk);
      @(negedge clk);
      defects.valid = 1'b0;
    end
    if (!top_open) begin
      ctrl.top_open   = 1'b0;
      ctrl.last_round = round_t'(rounds - 1);
    end
    @(negedge clk);
    ctrl.extract_done = 1'b1;
    wait_engine("seeding", fail_seen, timed_out, 0);

    // growth
    grow_start = cycle;
    if (!fail_seen && !timed_out) begin
      @(negedge clk);
      ctrl.phase = PHASE_GROW;
      ctrl.grow_start = 1'b1;
      grow_start = cycle;
      @(negedge clk);
      ctrl.grow_start = 1'b0;
      waited = 0;
      while (!done_seen && !fail_seen && waited < PhaseCycles) begin
        if (abort_at >= 0 && waited == abort_at) break;
        @(negedge clk);
        waited++;
      end
      timed_out = waited >= PhaseCycles;
      if (timed_out) check.fail($sformatf("growth did not end within %0d cycles", PhaseCycles));
    end
    ctrl.extract_done = 1'b0;

    if (timed_out) begin
      check.ok = 1'b0;
      verdict  = "timed out";
      abort_window();
    end else if (fail_seen || (abort_at >= 0 && !done_seen)) begin
      @(negedge clk);
      abort_window();
      if (abort_at >= 0) verdict = "aborted";
      else verdict = check.overflow_verdict();
    end else begin
      if (abort_at >= 0) begin
        check.fail($sformatf("growth ended before the abort at %0d cycles", abort_at));
      end
      check.finished_growth(done_cycle - seed_start);
      wait_engine("idle after growth", fail_seen, timed_out, 2);
      @(negedge clk);
      ctrl.phase = PHASE_PEEL;
      ctrl.peel_start = 1'b1;
      @(negedge clk);
      ctrl.peel_start = 1'b0;
      read_result(rounds);
      if (read_errors != 0) begin
        check.fail($sformatf("%0d errors in the peel-side reads", read_errors));
      end
      mismatches = compare_grown();
      if (mismatches != 0) begin
        check.fail($sformatf("%0d grown edges differ from the reference", mismatches));
      end
      mismatches = compare_partition(defect);
      if (mismatches != 0) check.fail($sformatf("%0d differences in the partition", mismatches));
      if (must_grow >= 0 && (!model.grown[must_grow] || !seen_grown[must_grow])) begin
        check.fail($sformatf("edge %0d did not grow", must_grow));
      end
      wait_engine("idle after the reads", fail_seen, timed_out, 2);
      if (fail_seen || timed_out) check.ok = 1'b0;
      verdict = check.ok ? "matches" : "differs";
      end_window();
    end
    if (must_fail && !fail_seen) check.fail("fail_edge expected");
    if (checker_failures() != assertions) begin
      check.fail($sformatf("%0d assertion failures", checker_failures() - assertions));
    end

    if (done_seen) begin
      $display("%-26s defects %4d steps %3d store %4d seed %5d grow %6d cycles %6d  %s", name,
               list.size(), model.steps, model.max_live, grow_start - seed_start,
               done_cycle - grow_start, done_cycle - seed_start, verdict);
    end else begin
      $display("%-26s defects %4d steps %3d store %4d seed %5d grow %6d cycles      -  %s", name,
               list.size(), model.steps, model.max_live, grow_start - seed_start,
               cycle - grow_start, verdict);
    end
    check.close_window();
  endtask

  int list[$];
  int table_random[8];
  int extra;

  initial begin
    idle_ctrl(ctrl);
    ctrl.commit_req = 1'b0;
    ctrl.fail_defect = 1'b0;
    csr.apply = 1'b0;
    csr.shadow_weights = WeightsReset;
    csr.weights_pending = 1'b0;
    defects.valid = 1'b0;
    defects.vertex = '0;
    peel_uf.req_valid = '0;
    for (int l = 0; l < Contexts; l++) begin
      peel_uf.req_op[l] = UF_FIND;
      peel_uf.req_a[l] = '0;
      peel_uf.req_b[l] = '0;
      peel_uf.req_tag[l] = '0;
      peel_uf.req_peel[l] = '0;
      open_count[l] = 0;
    end
    peel_vtx.req_valid = 1'b0;
    peel_vtx.req_vertex = '0;
    peel_vtx.req_expand = 1'b0;
    peel_vtx.req_tag = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check.run_windows();

    // more random windows on request
    if (!$value$plusargs("windows=%d", extra)) extra = 0;
    for (int w = 0; w < extra; w++) begin
      int rate;
      bit top_open;
      int rounds;
      rate = 50 + $urandom_range(1000);
      top_open = $urandom_range(2) != 0;
      rounds = top_open ? 26 : 1 + $urandom_range(25);
      check.sampled_defects(rounds, top_open, rate, list);
      if ($urandom_range(1) == 0) begin
        run_window($sformatf("random %0d/100k flat", rate), list, top_open, rounds, WeightsFlat);
      end else begin
        foreach (table_random[k]) table_random[k] = $urandom_range(15);
        run_window($sformatf("random %0d/100k weights", rate), list, top_open, rounds,
                   table_random);
      end
    end

    $display("tb_core: %0d windows, %0d passed, %0d failed; %0d steps in %0d cycles", check.windows,
             check.passed, check.failed, check.total_steps, check.total_grow_cycles);
    if (check.failed != 0 || check.windows == 0) begin
      $error("tb_core: FAIL");
    end else begin
      $display("tb_core: PASS");
    end
    $finish;
  end

endmodule
