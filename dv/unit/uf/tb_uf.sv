module tb_uf;
  import sar_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned TagCount = 64;
  localparam int unsigned LaneContexts = 4;
  localparam int unsigned ContextCount = Lanes * LaneContexts;
  localparam int unsigned BufferDepth = 12;
  localparam int unsigned PoolSize = 48;
  localparam int unsigned UniteBound = 256;
  localparam int unsigned IdleAfterAbort = 16;
  localparam int unsigned ReportedErrors = 20;

  typedef struct {
    uf_op_e op;
    vertex_t a;
    vertex_t b;
    peel_update_t peel;
  } request_t;

  typedef struct {
    int unsigned lane;
    tag_t tag;
    uf_rsp_t rsp;
  } response_t;

  logic clk;
  logic rst_n;

  sar_ctrl_if ctrl ();
  sar_uf_if #(.LANES(Lanes)) grow ();
  sar_uf_if #(.LANES(Lanes)) peel ();

  sar_uf u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.uf),
      .grow_lanes(grow.server),
      .peel_lanes(peel.server)
  );

  // model of the root table
  uf_rec_t model[RootRecords];

  // lane drivers
  request_t lane_queue[Lanes][$];
  logic [Lanes-1:0] drive_valid;
  request_t drive_req[Lanes];
  tag_t drive_tag[Lanes];
  int unsigned issue_percent;

  // outstanding requests
  bit busy_tag[Lanes][TagCount];
  request_t open_req[Lanes][TagCount];
  longint unsigned open_cycle[Lanes][TagCount];
  bit open_peel[Lanes][TagCount];
  int unsigned open_count;

  // results
  longint unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  int unsigned responses;
  int unsigned unite_latency_max;
  int unsigned commits_this_cycle;
  bit watch_writes;
  int unsigned late_writes;
  bit flip_on_queue;
  bit flipped;
  bit flip_idle_seen;
  int unsigned compress_writes;
  int unsigned peel_compress_writes;
  int unsigned late_responses;
  bit dropped;

  // one-root throughput
  vertex_t hot_root;
  bit hot_watch;
  longint unsigned hot_cycles[$];

  // stale-root scenario
  bit stale_watch;
  vertex_t stale_r;
  vertex_t stale_s;
  bit stale_linked;
  bit stale_held;
  bit stale_evicted;
  bit stale_present;
  tag_t stale_tag;

  // vertices whose next find must start one hop below the root
  bit one_hop[int unsigned];
  int unsigned one_hop_seen;

  // claims
  int unsigned claims_free;
  bit trace;
  int unsigned open_before;

  // design state seen by the bench
  logic [Banks-1:0] bank_write;
  logic [Banks-1:0] bank_compress;
  logic [Banks-1:0] bank_queued;
  vertex_t bank_vertex[Banks];
  logic [ContextCount-1:0] slot_a_done;
  logic [ContextCount-1:0] slot_b_done;
  vertex_t slot_a_vertex[ContextCount];

  for (genvar k = 0; k < Banks; k++) begin : g_bank_probe
    assign bank_write[k] = u_dut.g_bank[k].u_bank.ram.req && u_dut.g_bank[k].u_bank.ram.we;
    assign bank_compress[k] = u_dut.g_bank[k].u_bank.mem_enable &&
        u_dut.g_bank[k].u_bank.mem_kind_q == sar_uf_pkg::ACCESS_COMPRESS;
    assign bank_queued[k] = u_dut.g_bank[k].u_bank.queue_count_q != '0;
    assign bank_vertex[k] = u_dut.g_bank[k].u_bank.mem_vertex_q;
  end

  for (genvar c = 0; c < ContextCount; c++) begin : g_context_probe
    assign slot_a_done[c]   = u_dut.g_context[c].g_slot[0].u_slot.state_q == sar_uf_pkg::SLOT_DONE;
    assign slot_b_done[c]   = u_dut.g_context[c].g_slot[1].u_slot.state_q == sar_uf_pkg::SLOT_DONE;
    assign slot_a_vertex[c] = u_dut.g_context[c].g_slot[0].u_slot.vertex_q;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "tb_uf: watchdog after %0d cycles", MaxCycles);
  end

  // request ports
  for (genvar l = 0; l < Lanes; l++) begin : g_drive
    assign grow.req_valid[l] = drive_valid[l] && ctrl.phase != PHASE_PEEL;
    assign peel.req_valid[l] = drive_valid[l] && ctrl.phase == PHASE_PEEL;
    assign grow.req_op[l] = drive_req[l].op;
    assign grow.req_a[l] = drive_req[l].a;
    assign grow.req_b[l] = drive_req[l].b;
    assign grow.req_tag[l] = drive_tag[l];
    assign grow.req_peel[l] = drive_req[l].peel;
    assign peel.req_op[l] = drive_req[l].op;
    assign peel.req_a[l] = drive_req[l].a;
    assign peel.req_b[l] = drive_req[l].b;
    assign peel.req_tag[l] = drive_tag[l];
    assign peel.req_peel[l] = drive_req[l].peel;
  end

  // model
  function automatic vertex_t model_find(vertex_t vertex);
    vertex_t v;
    v = vertex;
    for (int hop = 0; hop < RootRecords && model[v].parent != v; hop++) begin
      v = model[v].parent;
    end
    return v;
  endfunction

  function automatic uf_rec_t singleton(vertex_t vertex);
    uf_rec_t rec;
    rec = '0;
    rec.parent = vertex;
    rec.size = size_t'(1);
    return rec;
  endfunction

  task automatic model_reset();
    for (int v = 0; v < RootRecords; v++) begin
      model[v] = singleton(vertex_t'(v));
    end
  endtask

  // equal records, where a parent pointer may point anywhere up the same tree
  function automatic bit same_record(uf_rec_t seen, uf_rec_t expected);
    uf_rec_t masked;
    masked = seen;
    masked.parent = expected.parent;
    if (expected.parent == seen.parent) begin
      return masked == expected;
    end
    return masked == expected && model_find(seen.parent) == model_find(expected.parent);
  endfunction

  function automatic void expect_true(bit condition, string what, int unsigned lane, tag_t tag);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= ReportedErrors) begin
        $error("tb_uf: cycle %0d lane %0d tag %0d: %s", cycle, lane, tag, what);
      end
    end
  endfunction

  // checks one response against the model and applies it
  function automatic void check_response(int unsigned lane, tag_t tag, uf_rsp_t rsp);
    request_t req;
    vertex_t ra;
    vertex_t rb;
    vertex_t winner;
    vertex_t loser;
    uf_rec_t rec_a;
    uf_rec_t rec_b;
    uf_rec_t merged;
    bit a_wins;
    int unsigned latency;

    req = open_req[lane][tag];
    if (trace) begin
      $display(
          "tb_uf: %0d lane %0d tag %0d %s a %0d b %0d -> root_a %0d root_b %0d new %0d same %0d",
          cycle, lane, tag, req.op.name(), req.a, req.b, rsp.root_a, rsp.root_b, rsp.new_root,
          rsp.same);
    end
    latency = int'(cycle - open_cycle[lane][tag]);
    ra = model_find(req.a);
    rec_a = model[ra];
    unique case (req.op)
      UF_FIND: begin
        expect_true(rsp.root_a == ra, $sformatf(
                    "find %0d root %0d, model %0d", req.a, rsp.root_a, ra), lane, tag);
        expect_true(rsp.root_rec_a == rec_a, $sformatf("find %0d root record", req.a), lane, tag);
        expect_true(model_find(rsp.self_a.parent) == ra, $sformatf("find %0d own parent", req.a),
                    lane, tag);
        if (one_hop.exists(int'(req.a))) begin
          expect_true(rsp.self_a.parent == ra, $sformatf(
                      "find %0d starts at parent %0d, not at root %0d", req.a, rsp.self_a.parent, ra
                      ), lane, tag);
          one_hop.delete(int'(req.a));
          one_hop_seen++;
        end
      end
      UF_UNITE: begin
        if (latency > unite_latency_max) begin
          unite_latency_max = latency;
        end
        expect_true(rsp.root_a == ra, $sformatf(
                    "unite %0d-%0d root a %0d, model %0d", req.a, req.b, rsp.root_a, ra), lane,
                    tag);
        expect_true(rsp.root_rec_a == rec_a, $sformatf("unite %0d-%0d root record a", req.a, req.b),
                    lane, tag);
        expect_true(rsp.newly_a == !model[req.a].clustered, "unite newly_a", lane, tag);
        if (32'(req.b) == BoundaryVertex) begin
          expect_true(rsp.root_b == vertex_t'(BoundaryVertex), "boundary unite root b", lane, tag);
          expect_true(!rsp.same && !rsp.newly_b, "boundary unite flags", lane, tag);
          merged = rec_a;
          merged.boundary = 1'b1;
          merged.clustered = 1'b1;
          expect_true(rsp.new_root == ra && rsp.new_rec == merged, "boundary unite result", lane,
                      tag);
          model[ra] = merged;
        end else begin
          rb = model_find(req.b);
          rec_b = model[rb];
          expect_true(rsp.root_b == rb, $sformatf(
                      "unite %0d-%0d root b %0d, model %0d", req.a, req.b, rsp.root_b, rb), lane,
                      tag);
          expect_true(rsp.root_rec_b == rec_b, $sformatf("unite %0d-%0d root record b", req.a, req.b
                      ), lane, tag);
          expect_true(rsp.same == (ra == rb), "unite same", lane, tag);
          expect_true(rsp.newly_b == !model[req.b].clustered, "unite newly_b", lane, tag);
          if (ra == rb) begin
            merged = rec_a;
            merged.clustered = 1'b1;
            expect_true(rsp.new_root == ra && rsp.new_rec == merged, "unite same result", lane,
                        tag);
            model[ra] = merged;
          end else begin
            a_wins = rec_a.size > rec_b.size || (rec_a.size == rec_b.size && ra < rb);
            winner = a_wins ? ra : rb;
            loser = a_wins ? rb : ra;
            merged = model[winner];
            merged.size = rec_a.size + rec_b.size;
            merged.parity = rec_a.parity ^ rec_b.parity;
            merged.boundary = rec_a.boundary | rec_b.boundary;
            merged.clustered = 1'b1;
            expect_true(rsp.new_root == winner, $sformatf(
                        "unite %0d-%0d new root %0d, model %0d", req.a, req.b, rsp.new_root, winner
                        ), lane, tag);
            expect_true(rsp.new_rec == merged, "unite merged record", lane, tag);
            model[loser].parent = winner;
            model[loser].clustered = 1'b1;
            model[winner] = merged;
          end
          model[req.b].clustered = 1'b1;
        end
        model[req.a].clustered = 1'b1;
      end
      UF_SEED: begin
        expect_true(rsp.root_a == ra && rsp.root_rec_a == rec_a, "seed record before", lane, tag);
        merged = rec_a;
        merged.parity = 1'b1;
        merged.clustered = 1'b1;
        merged.defect = 1'b1;
        expect_true(rsp.new_rec == merged, "seed result", lane, tag);
        model[ra] = merged;
      end
      UF_CLAIM: begin
        expect_true(rsp.root_a == ra && rsp.root_rec_a == rec_a, "claim root record", lane, tag);
        expect_true(rsp.was_claimed == rec_a.claim, "claim was_claimed", lane, tag);
        if (!rsp.was_claimed) begin
          claims_free++;
        end
        model[ra].claim = 1'b1;
      end
      UF_PEEL: begin
        // compression may have moved the parent of a vertex that is not a root
        expect_true(same_record(rsp.self_a, model[req.a]), $sformatf("peel %0d record before", req.a
                    ), lane, tag);
        model[req.a].reached  = model[req.a].reached | req.peel.set_reached;
        model[req.a].residual = model[req.a].residual ^ req.peel.toggle_residual;
        expect_true(same_record(rsp.new_rec, model[req.a]), "peel result", lane, tag);
      end
      default: expect_true(1'b0, "unknown op", lane, tag);
    endcase
  endfunction

  // bench process: handshakes, responses, monitors and the next requests
  always @(posedge clk) begin
    response_t finds[$];
    response_t commits[$];
    response_t item;
    logic [Lanes-1:0] taken;
    logic ready;
    logic valid;
    tag_t tag;
    uf_rsp_t rsp;

    cycle++;
    open_before = open_count;
    taken = '0;
    finds = {};
    commits = {};
    if (rst_n) begin
      // taken requests
      for (int l = 0; l < Lanes; l++) begin
        ready = (ctrl.phase == PHASE_PEEL) ? peel.req_ready[l] : grow.req_ready[l];
        if (drive_valid[l] && ready) begin
          busy_tag[l][drive_tag[l]]   = 1'b1;
          open_req[l][drive_tag[l]]   = drive_req[l];
          open_cycle[l][drive_tag[l]] = cycle;
          open_peel[l][drive_tag[l]]  = ctrl.phase == PHASE_PEEL;
          open_count++;
          taken[l] = 1'b1;
          drive_valid[l] <= 1'b0;
        end
      end

      // responses, finds ahead of commits in the same cycle
      for (int l = 0; l < Lanes; l++) begin
        for (int side = 0; side < 2; side++) begin
          valid = (side == 0) ? grow.rsp_valid[l] : peel.rsp_valid[l];
          tag   = (side == 0) ? grow.rsp_tag[l] : peel.rsp_tag[l];
          rsp   = (side == 0) ? grow.rsp[l] : peel.rsp[l];
          if (valid === 1'b1) begin
            if (dropped) begin
              late_responses++;
            end else if (!busy_tag[l][tag] || open_peel[l][tag] != (side == 1)) begin
              expect_true(1'b0, "response without a request", l, tag);
            end else begin
              item = '{lane: l, tag: tag, rsp: rsp};
              if (open_req[l][tag].op == UF_FIND) begin
                finds.push_back(item);
              end else begin
                commits.push_back(item);
              end
            end
          end
        end
      end
      commits_this_cycle = commits.size();
      expect_true(commits.size() <= 1, "more than one commit in a cycle", 0, 0);
      foreach (finds[i]) begin
        check_response(finds[i].lane, finds[i].tag, finds[i].rsp);
      end
      foreach (commits[i]) begin
        if (stale_watch && commits[i].lane == 0 && open_req[0][commits[i].tag].op == UF_UNITE &&
            model_find(
                open_req[0][commits[i].tag].a
            ) == stale_s && model_find(
                open_req[0][commits[i].tag].b
            ) == stale_r) begin
          stale_linked = 1'b1;
          for (int c = 3 * LaneContexts; c < 4 * LaneContexts; c++) begin
            if (slot_a_done[c] && !slot_b_done[c] && slot_a_vertex[c] == stale_r) begin
              stale_held = 1'b1;
            end
          end
        end
        if (stale_watch && commits[i].lane == 3 && commits[i].tag == stale_tag) begin
          stale_evicted = !stale_present;
          expect_true(stale_linked, "stale case: the other union came late", 3, stale_tag);
          expect_true(commits[i].rsp.root_a == stale_s,
                      "stale case: unite did not use the new root", 3, stale_tag);
        end
        if (hot_watch && open_req[commits[i].lane][commits[i].tag].op == UF_UNITE &&
            commits[i].rsp.new_root == hot_root) begin
          hot_cycles.push_back(cycle);
        end
        check_response(commits[i].lane, commits[i].tag, commits[i].rsp);
      end
      foreach (finds[i]) begin
        busy_tag[finds[i].lane][finds[i].tag] = 1'b0;
        open_count--;
        responses++;
      end
      foreach (commits[i]) begin
        busy_tag[commits[i].lane][commits[i].tag] = 1'b0;
        open_count--;
        responses++;
      end

      // r or s in the buffer while the commit in flight was computed
      stale_present = 1'b0;
      for (int e = 0; e < BufferDepth; e++) begin
        if (u_dut.u_buffer.valid_q[e] &&
            (u_dut.u_buffer.vertex_q[e] == stale_r || u_dut.u_buffer.vertex_q[e] == stale_s)) begin
          stale_present = 1'b1;
        end
      end

      // an abort drops every open request
      if (ctrl.abort === 1'b1) begin
        dropped = 1'b1;
        watch_writes = 1'b1;
        for (int l = 0; l < Lanes; l++) begin
          lane_queue[l] = {};
          for (int t = 0; t < TagCount; t++) begin
            busy_tag[l][t] = 1'b0;
          end
        end
        open_count = 0;
      end

      // monitors
      if (watch_writes && |bank_write) begin
        late_writes++;
      end
      compress_writes += $countones(bank_compress);
      for (int k = 0; k < Banks; k++) begin
        if (bank_compress[k]) begin
          expect_true(model[bank_vertex[k]].parent != bank_vertex[k], $sformatf(
                      "bank %0d: compression write to root %0d", k, bank_vertex[k]), 0, 0);
        end
      end
      if (ctrl.phase != PHASE_SEED && ctrl.phase != PHASE_GROW && |bank_compress) begin
        peel_compress_writes++;
      end
      if (|bank_queued || |bank_compress) begin
        expect_true(!ctrl.uf_idle, "idle with compression writes queued", 0, 0);
      end
      if (open_before != 0 && open_count != 0 && !dropped) begin
        expect_true(!ctrl.uf_idle, "idle with requests open", 0, 0);
      end
      if (flip_on_queue && |bank_queued && !flipped) begin
        flipped = 1'b1;
        flip_idle_seen = ctrl.uf_idle;
        ctrl.phase <= PHASE_PEEL;
      end

      // next requests
      for (int l = 0; l < Lanes; l++) begin
        if ((!drive_valid[l] || taken[l]) && lane_queue[l].size() != 0 && !dropped &&
            $urandom_range(
                99
            ) < issue_percent) begin
          for (int t = 0; t < TagCount; t++) begin
            tag = tag_t'((int'(drive_tag[l]) + 1 + t) % TagCount);
            if (!busy_tag[l][tag]) begin
              drive_req[l]   <= lane_queue[l].pop_front();
              drive_tag[l]   <= tag;
              drive_valid[l] <= 1'b1;
              break;
            end
          end
        end
      end
    end
  end

  // test steps
  task automatic step(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic issue(int unsigned lane, uf_op_e op, int unsigned a, int unsigned b = 0,
                       bit set_reached = 1'b0, bit toggle_residual = 1'b0);
    request_t req;
    req.op = op;
    req.a = vertex_t'(a);
    req.b = vertex_t'(b);
    req.peel = '{set_reached: set_reached, toggle_residual: toggle_residual};
    lane_queue[lane].push_back(req);
  endtask

  function automatic bit queues_empty();
    for (int l = 0; l < Lanes; l++) begin
      if (lane_queue[l].size() != 0 || drive_valid[l]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain();
    while (!queues_empty() || open_count != 0 || !ctrl.uf_idle) begin
      @(posedge clk);
    end
    step(1);
  endtask

  task automatic set_phase(phase_e phase);
    @(posedge clk);
    ctrl.phase <= phase;
    @(posedge clk);
  endtask

  task automatic new_window();
    drain();
    @(posedge clk);
    ctrl.phase <= PHASE_CLEAR;
    ctrl.clear <= 1'b1;
    @(posedge clk);
    ctrl.clear <= 1'b0;
    ctrl.phase <= PHASE_SEED;
    model_reset();
    @(posedge clk);
  endtask

  task automatic finish_case(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("tb_uf: %s passed", name);
    end else begin
      failed++;
      $display("tb_uf: %s FAILED (%0d errors)", name, errors - errors_before);
    end
  endtask

  function automatic int unsigned pick(const ref int unsigned pool[$]);
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  // random finds and unites on shared roots, then claims and peel updates
  task automatic random_case(int unsigned rounds);
    int unsigned start_errors;
    int unsigned pool[$];
    int unsigned v;
    int unsigned choice;

    start_errors = errors;
    new_window();
    pool = {};
    while (pool.size() < PoolSize) begin
      v = $urandom_range(Vertices - 1);
      if (!(v inside {pool})) begin
        pool.push_back(v);
      end
    end

    issue_percent = 80;
    for (int i = 0; i < PoolSize / 3; i++) begin
      issue(i % Lanes, UF_SEED, pool[i]);
      issue((i + 1) % Lanes, UF_FIND, pick(pool));
    end
    drain();

    set_phase(PHASE_GROW);
    for (int i = 0; i < rounds; i++) begin
      for (int l = 0; l < Lanes; l++) begin
        choice = $urandom_range(99);
        if (choice < 45) begin
          issue(l, UF_FIND, pick(pool));
        end else if (choice < 50) begin
          issue(l, UF_UNITE, pick(pool), BoundaryVertex);
        end else begin
          issue(l, UF_UNITE, pick(pool), pick(pool));
        end
      end
    end
    drain();

    set_phase(PHASE_PEEL);
    for (int i = 0; i < rounds / 2; i++) begin
      for (int l = 0; l < Lanes; l++) begin
        choice = $urandom_range(99);
        if (choice < 30) begin
          issue(l, UF_CLAIM, pick(pool));
        end else if (choice < 70) begin
          issue(l, UF_PEEL, pick(pool), 0, 1'($urandom_range(1)), 1'($urandom_range(1)));
        end else begin
          issue(l, UF_FIND, pick(pool));
        end
      end
    end
    drain();

    // nothing survives the clear
    new_window();
    set_phase(PHASE_GROW);
    for (int i = 0; i < PoolSize; i++) begin
      issue(i % Lanes, UF_FIND, pool[i]);
    end
    drain();
    finish_case($sformatf("random (%0d rounds)", rounds), start_errors);
  endtask

  // two lanes unite on one root in the same cycle, again and again
  task automatic livelock_case();
    int unsigned start_errors;

    start_errors = errors;
    new_window();
    set_phase(PHASE_GROW);
    issue_percent = 100;
    for (int i = 0; i < 64; i++) begin
      issue(0, UF_UNITE, 100, 200 + 2 * i);
      issue(1, UF_UNITE, 100, 201 + 2 * i);
    end
    drain();
    expect_true(model[model_find(100)].size == 129, "livelock: cluster size", 0, 0);
    finish_case("livelock", start_errors);
  endtask

  // four lanes unite into one root
  task automatic one_root_case();
    int unsigned start_errors;
    int unsigned total;
    int unsigned first;
    int unsigned last;
    real rate;

    start_errors = errors;
    new_window();
    set_phase(PHASE_GROW);
    issue_percent = 100;
    total = 400;
    hot_root = vertex_t'(5);
    hot_cycles = {};
    hot_watch = 1'b1;
    for (int i = 0; i < total; i++) begin
      issue(i % Lanes, UF_UNITE, 5, 600 + i);
    end
    drain();
    hot_watch = 1'b0;
    expect_true(hot_cycles.size() == total, "one root: unites on the root", 0, 0);
    first = 32;
    last  = total - 32;
    rate  = real'(last - first) / real'(hot_cycles[last] - hot_cycles[first]);
    $display("tb_uf: one root: %0d unites in %0d cycles, %0.3f per cycle in steady state", total,
             hot_cycles[total-1] - hot_cycles[0] + 1, rate);
    expect_true(rate >= 1.0, $sformatf("one root: %0.3f unites per cycle", rate), 0, 0);
    finish_case("four lanes into one root", start_errors);
  endtask

  // builds groups whose fourth vertex sits two hops below its root
  task automatic build_deep(int unsigned base, int unsigned groups);
    for (int g = 0; g < groups; g++) begin
      issue(g % Lanes, UF_UNITE, base + 8 * g, base + 8 * g + 1);
      issue((g + 1) % Lanes, UF_UNITE, base + 8 * g + 2, base + 8 * g + 3);
    end
    drain();
    for (int g = 0; g < groups; g++) begin
      issue(g % Lanes, UF_UNITE, base + 8 * g, base + 8 * g + 2);
    end
    drain();
  endtask

  // compression writes queued when growth ends
  task automatic compress_case();
    int unsigned start_errors;
    int unsigned writes_earlier;

    start_errors = errors;
    new_window();
    set_phase(PHASE_GROW);
    issue_percent = 100;
    build_deep(300, 16);

    // compression happens in growth
    writes_earlier = compress_writes;
    for (int g = 0; g < 4; g++) begin
      issue(g % Lanes, UF_FIND, 300 + 8 * g + 3);
    end
    drain();
    expect_true(compress_writes > writes_earlier, "compress: no compression write in growth", 0, 0);

    // the phase moves on while the queue holds writes
    flipped = 1'b0;
    flip_on_queue = 1'b1;
    peel_compress_writes = 0;
    for (int g = 4; g < 12; g++) begin
      issue(g % Lanes, UF_FIND, 300 + 8 * g + 3);
    end
    while (!flipped) begin
      @(posedge clk);
    end
    flip_on_queue = 1'b0;
    expect_true(!flip_idle_seen, "compress: idle with a write queued", 0, 0);
    drain();

    // finds in peel only read
    for (int g = 12; g < 16; g++) begin
      issue(g % Lanes, UF_FIND, 300 + 8 * g + 3);
    end
    drain();
    expect_true(peel_compress_writes == 0, "compress: compression write in peel", 0, 0);
    finish_case("compression queued at the end of growth", start_errors);
  endtask

  // A find or unite that climbs two hops rewrites its starting vertex, operand b included, so
  // the next find of that vertex starts one hop below the root. The idle gaps move the compression
  // queue through its entries.
  task automatic one_hop_case();
    int unsigned start_errors;
    int unsigned deep;

    start_errors = errors;
    new_window();
    set_phase(PHASE_GROW);
    issue_percent = 100;
    build_deep(1500, 12);
    one_hop_seen = 0;
    for (int g = 0; g < 12; g++) begin
      deep = 1500 + 8 * g + 3;
      expect_true(model[deep].parent != model_find(deep), "one hop: vertex not two hops deep", 0,
                  0);
      if (g % 3 == 0) begin
        issue(g % Lanes, UF_FIND, deep);
      end else if (g % 3 == 1) begin
        issue(g % Lanes, UF_UNITE, 1700 + g, deep);
      end else begin
        issue(g % Lanes, UF_UNITE, 1700 + g, deep);
        issue((g + 1) % Lanes, UF_UNITE, deep - 2, BoundaryVertex);
      end
      drain();
      step(g);
      one_hop[deep] = 1'b1;
      issue((g + 2) % Lanes, UF_FIND, deep);
      drain();
    end
    expect_true(one_hop_seen == 12 && one_hop.size() == 0, "one hop: finds missing", 0, 0);
    finish_case("compressed vertex one hop below its root", start_errors);
  endtask

  // seed, claim and peel updates
  task automatic seed_claim_peel_case();
    int unsigned start_errors;

    start_errors = errors;
    new_window();
    issue_percent = 100;
    issue(0, UF_SEED, 10);
    issue(1, UF_SEED, 11);
    issue(2, UF_SEED, 12);
    issue(3, UF_SEED, 20);
    issue(0, UF_FIND, 10);
    drain();

    set_phase(PHASE_GROW);
    issue(0, UF_UNITE, 10, 11);
    issue(1, UF_UNITE, 12, 13);
    issue(2, UF_UNITE, 20, BoundaryVertex);
    drain();
    issue(3, UF_UNITE, 13, 10);
    drain();
    expect_true(model[model_find(10)].parity == 1'b1 && model[model_find(10)].size == 4,
                "seed: cluster of three defects", 0, 0);

    set_phase(PHASE_PEEL);
    claims_free = 0;
    issue(0, UF_CLAIM, 11);
    issue(1, UF_CLAIM, 13);
    issue(2, UF_CLAIM, 10);
    issue(3, UF_CLAIM, 12);
    drain();
    expect_true(claims_free == 1, $sformatf("claim: %0d first claims on one root", claims_free), 0,
                0);
    for (int l = 0; l < Lanes; l++) begin
      issue(l, UF_PEEL, 11, 0, 1'b1, 1'b1);
      issue(l, UF_PEEL, 10, 0, 1'b0, 1'b1);
    end
    issue(0, UF_CLAIM, 20);
    drain();
    expect_true(model[11].reached && !model[11].residual, "peel: four toggles", 0, 0);
    expect_true(model[10].residual == 1'b0 && model[10].claim, "peel: root record kept", 0, 0);
    finish_case("seed, claim and peel", start_errors);
  endtask

  // abort in the middle of traffic, then clear
  task automatic abort_case();
    int unsigned start_errors;
    int unsigned idle_wait;

    start_errors = errors;
    new_window();
    set_phase(PHASE_GROW);
    issue_percent = 90;
    for (int i = 0; i < 400; i++) begin
      issue(i % Lanes, UF_UNITE, $urandom_range(999), $urandom_range(999));
      issue((i + 1) % Lanes, UF_FIND, $urandom_range(999));
    end
    late_writes = 0;
    late_responses = 0;
    step(150);
    expect_true(open_count != 0, "abort: no traffic in flight", 0, 0);
    @(posedge clk);
    ctrl.abort <= 1'b1;
    @(posedge clk);
    ctrl.abort <= 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      drive_valid[l] <= 1'b0;
    end
    idle_wait = 0;
    while (!ctrl.uf_idle) begin
      @(posedge clk);
      idle_wait++;
    end
    expect_true(idle_wait <= IdleAfterAbort, $sformatf("abort: idle after %0d cycles", idle_wait),
                0, 0);
    step(20);
    @(posedge clk);
    ctrl.phase <= PHASE_CLEAR;
    ctrl.clear <= 1'b1;
    @(posedge clk);
    ctrl.clear <= 1'b0;
    ctrl.phase <= PHASE_GROW;
    model_reset();
    step(20);
    watch_writes = 1'b0;
    dropped = 1'b0;
    expect_true(late_writes == 0, $sformatf("abort: %0d writes after the abort", late_writes), 0,
                0);
    expect_true(late_responses == 0, $sformatf(
                "abort: %0d responses after the abort", late_responses), 0, 0);
    for (int i = 0; i < 64; i++) begin
      issue(i % Lanes, UF_FIND, i * 15);
    end
    drain();
    finish_case("abort and clear", start_errors);
  endtask

  // a unite holds root r while r is linked under s and both records leave the buffer
  task automatic stale_root_case();
    int unsigned start_errors;
    int unsigned leaf;

    start_errors = errors;
    new_window();
    set_phase(PHASE_GROW);
    issue_percent = 100;

    // s: a cluster of four; r: a cluster of two
    issue(0, UF_UNITE, 1000, 1001);
    issue(1, UF_UNITE, 1002, 1003);
    issue(2, UF_UNITE, 1100, 1101);
    drain();
    issue(0, UF_UNITE, 1000, 1002);

    // a binomial tree of 32 vertices with a leaf five hops below its root
    for (int width = 1; width < 32; width = width * 2) begin
      for (int i = 0; i < 32; i = i + 2 * width) begin
        issue(i / (2 * width) % Lanes, UF_UNITE, 1200 + i, 1200 + i + width);
      end
      drain();
    end
    leaf = 1231;

    // unrelated unions push the tree out of the buffer
    for (int i = 0; i < 16; i++) begin
      issue(i % Lanes, UF_UNITE, 1300 + 2 * i, 1301 + 2 * i);
    end
    drain();
    stale_s = model_find(1000);
    stale_r = model_find(1100);

    // Lane 3 holds r while it climbs from the leaf, lane 0 links r under s, and lanes 1 and 2
    // keep the buffer turning over.
    stale_watch = 1'b1;
    stale_linked = 1'b0;
    stale_held = 1'b0;
    stale_evicted = 1'b0;
    issue(3, UF_UNITE, 1100, leaf);
    @(posedge clk);
    while (drive_valid[3] !== 1'b1) begin
      @(posedge clk);
    end
    stale_tag = drive_tag[3];
    step(4);
    issue(0, UF_UNITE, 1003, 1101);
    for (int i = 0; i < 24; i++) begin
      issue(1, UF_UNITE, 1400 + 4 * i, 1401 + 4 * i);
      issue(2, UF_UNITE, 1402 + 4 * i, 1403 + 4 * i);
    end
    drain();
    stale_watch = 1'b0;
    expect_true(stale_held, "stale case: lane 3 did not hold r when it was linked", 0, 0);
    $display(
        "tb_uf: stale root: r %0d linked under s %0d while held, records gone from the buffer: %0d",
        stale_r, stale_s, stale_evicted);
    expect_true(stale_evicted, "stale case: records still in the buffer", 0, 0);
    finish_case("stale root", start_errors);
  endtask

  initial begin
    rst_n = 1'b0;
    ctrl.phase = PHASE_IDLE;
    ctrl.abort = 1'b0;
    ctrl.clear = 1'b0;
    drive_valid = '0;
    issue_percent = 80;
    cycle = 0;
    checks = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    open_count = 0;
    dropped = 1'b0;
    watch_writes = 1'b0;
    flip_on_queue = 1'b0;
    hot_watch = 1'b0;
    stale_watch = 1'b0;
    unite_latency_max = 0;
    compress_writes = 0;
    for (int l = 0; l < Lanes; l++) begin
      drive_tag[l] = '0;
      drive_req[l] = '{op: UF_FIND, a: '0, b: '0, peel: '0};
      for (int t = 0; t < TagCount; t++) begin
        busy_tag[l][t] = 1'b0;
      end
    end
    model_reset();
    trace = $test$plusargs("uf_trace");
    step(4);
    rst_n <= 1'b1;
    step(2);

    random_case(300);
    livelock_case();
    one_root_case();
    compress_case();
    one_hop_case();
    seed_claim_peel_case();
    abort_case();
    stale_root_case();
    random_case(600);

    $display("tb_uf: %0d responses, %0d checks, longest unite %0d cycles, %0d compression writes",
             responses, checks, unite_latency_max, compress_writes);
    expect_true(unite_latency_max <= UniteBound, "unite bound", 0, 0);
    if (errors != 0) begin
      failed = (failed == 0) ? 1 : failed;
    end
    $display("tb_uf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_uf: %0d errors", errors);
    end
    $finish;
  end
endmodule
