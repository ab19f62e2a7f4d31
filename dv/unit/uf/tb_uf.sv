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
  localparam int unsigned QuietAfterClear = 8;
  localparam int unsigned EndSeed = 1;
  localparam int unsigned EndGrow = 2;
  localparam int unsigned EndPeel = 3;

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
  int unsigned hot_windows;
  int unsigned open_before;

  // hazard counts
  typedef enum int unsigned {
    HAZARD_SHARED_NEXT,
    HAZARD_SHARED_SECOND,
    HAZARD_WINNER_COMMIT,
    HAZARD_LOSER_COMMIT,
    HAZARD_WINNER_LINKED,
    HAZARD_WINNER_FIND,
    HAZARD_LOSER_FIND,
    HAZARD_CLAIM_AFTER_UNION,
    HAZARD_PEEL_LOSER,
    HAZARD_PEEL_LOSER_BUFFERED,
    HAZARD_PEEL_REWRITE,
    HAZARD_CLAIM_REWRITE,
    HAZARD_BUFFER_URGENT,
    HAZARD_BUFFER_DIRTY,
    HAZARD_ENTRY_REUSED,
    HAZARD_ROOT_RETURNED,
    HAZARD_ABORT_OPEN,
    HAZARD_ABORT_COMMIT,
    HAZARD_ABORT_DIRTY,
    HAZARD_CLEAR_DIRTY,
    HAZARD_KINDS
  } hazard_e;

  typedef struct {
    bit valid;
    longint unsigned cycle;
    int unsigned lane;
    uf_op_e op;
    bit linked;
    vertex_t winner;
    vertex_t loser;
    vertex_t written;
  } commit_note_t;

  localparam int unsigned ReturnWindow = 32;
  localparam int unsigned UrgentFree = 6;

  int unsigned hazards[HAZARD_KINDS];
  int unsigned hazards_mark[HAZARD_KINDS];
  longint unsigned cycle_mark;
  commit_note_t last_commit;
  commit_note_t last_union;
  longint unsigned linked_loser[int unsigned];
  vertex_t loser_order[$];
  longint unsigned left_buffer[int unsigned];
  bit open_buffered[Lanes][TagCount];
  longint unsigned peel_loser_gap_min;
  longint unsigned claim_union_gap_min;
  longint unsigned clear_cycle;
  int unsigned dirty_peak;
  logic [BufferDepth-1:0] held_valid;
  logic [BufferDepth-1:0] held_seen;
  vertex_t held_vertex[BufferDepth];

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

  logic [BufferDepth-1:0] buffer_valid;
  logic [BufferDepth-1:0] buffer_dirty;
  logic [BufferDepth-1:0] buffer_pending;
  vertex_t buffer_vertex[BufferDepth];

  assign buffer_valid   = u_dut.u_buffer.valid_q;
  assign buffer_dirty   = u_dut.u_buffer.dirty_q;
  assign buffer_pending = u_dut.u_buffer.pending_q;
  assign buffer_vertex  = u_dut.u_buffer.vertex_q;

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

  // hazard bookkeeping
  function automatic void count(hazard_e kind);
    hazards[kind]++;
  endfunction

  function automatic string hazard_name(hazard_e kind);
    unique case (kind)
      HAZARD_SHARED_NEXT:         return "unites of two lanes on one root, next cycle";
      HAZARD_SHARED_SECOND:       return "unites of two lanes on one root, second cycle";
      HAZARD_WINNER_COMMIT:       return "commit on the winner of the union just before";
      HAZARD_LOSER_COMMIT:        return "commit through the loser of the union just before";
      HAZARD_WINNER_LINKED:       return "union linking the winner of the union just before";
      HAZARD_WINNER_FIND:         return "find on the winner of a union 1-2 cycles before";
      HAZARD_LOSER_FIND:          return "find through the loser of a union 1-2 cycles before";
      HAZARD_CLAIM_AFTER_UNION:   return "first claim after growth on the last union";
      HAZARD_PEEL_LOSER:          return "first peel of a vertex linked as loser";
      HAZARD_PEEL_LOSER_BUFFERED: return "the same, its record in the buffer when taken";
      HAZARD_PEEL_REWRITE:        return "peel of a record the commit just before wrote";
      HAZARD_CLAIM_REWRITE:       return "claim of a root the commit just before wrote";
      HAZARD_BUFFER_URGENT:       return "cycles with fewer than 6 clean buffer entries";
      HAZARD_BUFFER_DIRTY:        return "cycles with every buffer entry dirty";
      HAZARD_ENTRY_REUSED:        return "buffer entries taken over by another vertex";
      HAZARD_ROOT_RETURNED:       return "commits on a root that left the buffer lately";
      HAZARD_ABORT_OPEN:          return "aborts with commits open";
      HAZARD_ABORT_COMMIT:        return "aborts in or right after a commit's cycle";
      HAZARD_ABORT_DIRTY:         return "aborts with dirty buffer entries";
      HAZARD_CLEAR_DIRTY:         return "clears with dirty buffer entries";
      default:                    return "unknown";
    endcase
  endfunction

  function automatic string hazard_line(const ref int unsigned from[HAZARD_KINDS]);
    string line;
    line = "";
    for (int k = 0; k < HAZARD_KINDS; k++) begin
      line = {line, $sformatf(" %0d", hazards[k] - from[k])};
    end
    return line;
  endfunction

  function automatic bit in_buffer(vertex_t vertex);
    for (int e = 0; e < BufferDepth; e++) begin
      if (buffer_valid[e] && buffer_vertex[e] == vertex) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit path_hits(vertex_t vertex, vertex_t target);
    vertex_t v;
    v = vertex;
    for (int hop = 0; hop < RootRecords; hop++) begin
      if (v == target) begin
        return 1'b1;
      end
      if (model[v].parent == v) begin
        return 1'b0;
      end
      v = model[v].parent;
    end
    return 1'b0;
  endfunction

  // 2: the vertex climbs through the loser of the commit, 1: its root is the commit's root
  function automatic int unsigned reach(vertex_t vertex, commit_note_t note);
    if (note.linked && path_hits(vertex, note.loser)) begin
      return 2;
    end
    return (model_find(vertex) == note.winner) ? 1 : 0;
  endfunction

  function automatic bit wrote(commit_note_t note, vertex_t vertex);
    return note.written == vertex || (note.linked && note.loser == vertex);
  endfunction

  function automatic bit returned(vertex_t root);
    return left_buffer.exists(int'(root)) && cycle - left_buffer[int'(root)] <= ReturnWindow;
  endfunction

  function automatic void forget_commits();
    last_commit.valid = 1'b0;
    last_union.valid  = 1'b0;
    linked_loser.delete();
    loser_order = {};
    left_buffer.delete();
  endfunction

  // counts the hazards a response meets, ahead of its check against the model
  function automatic void note_response(int unsigned lane, tag_t tag);
    request_t req;
    commit_note_t note;
    longint unsigned gap;
    int unsigned reach_a;
    int unsigned reach_b;
    bit pair;
    vertex_t ra;
    vertex_t rb;

    req  = open_req[lane][tag];
    pair = req.op == UF_UNITE && 32'(req.b) != BoundaryVertex;
    if (req.op == UF_FIND) begin
      if (last_union.valid && cycle - last_union.cycle inside {[1 : 2]}) begin
        reach_a = reach(req.a, last_union);
        if (reach_a == 2) begin
          count(HAZARD_LOSER_FIND);
        end else if (reach_a == 1) begin
          count(HAZARD_WINNER_FIND);
        end
      end
      return;
    end

    ra = model_find(req.a);
    rb = pair ? model_find(req.b) : ra;
    if (last_commit.valid) begin
      gap = cycle - last_commit.cycle;
      reach_a = reach(req.a, last_commit);
      reach_b = pair ? reach(req.b, last_commit) : 0;
      if (req.op == UF_UNITE && last_commit.op == UF_UNITE && last_commit.lane != lane &&
          gap <= 2 && (reach_a != 0 || reach_b != 0)) begin
        count(gap == 1 ? HAZARD_SHARED_NEXT : HAZARD_SHARED_SECOND);
      end
      if (last_commit.linked && gap <= 2 && req.op != UF_PEEL) begin
        if (reach_a == 2 || reach_b == 2) begin
          count(HAZARD_LOSER_COMMIT);
        end
        if (reach_a == 1 || reach_b == 1) begin
          count(HAZARD_WINNER_COMMIT);
        end
      end
      if (last_commit.linked && req.op == UF_CLAIM && reach_a != 0) begin
        count(HAZARD_CLAIM_AFTER_UNION);
        if (gap < claim_union_gap_min) begin
          claim_union_gap_min = gap;
        end
      end
      if (gap <= 2 && req.op == UF_PEEL && wrote(last_commit, req.a)) begin
        count(HAZARD_PEEL_REWRITE);
      end
      if (gap <= 2 && req.op == UF_CLAIM && wrote(last_commit, ra)) begin
        count(HAZARD_CLAIM_REWRITE);
      end
    end
    if (req.op == UF_PEEL && linked_loser.exists(int'(req.a))) begin
      count(HAZARD_PEEL_LOSER);
      if (open_buffered[lane][tag]) begin
        count(HAZARD_PEEL_LOSER_BUFFERED);
      end
      if (cycle - linked_loser[int'(req.a)] < peel_loser_gap_min) begin
        peel_loser_gap_min = cycle - linked_loser[int'(req.a)];
      end
      linked_loser.delete(int'(req.a));
    end
    if (req.op != UF_PEEL && (returned(ra) || (pair && returned(rb)))) begin
      count(HAZARD_ROOT_RETURNED);
    end

    // what this commit writes
    note = '{
        valid: 1'b1,
        cycle: cycle,
        lane: lane,
        op: req.op,
        linked: 1'b0,
        winner: ra,
        loser: ra,
        written: (req.op == UF_PEEL) ? req.a : ra
    };
    if (pair && ra != rb) begin
      note.linked = 1'b1;
      if (model[rb].size > model[ra].size || (model[rb].size == model[ra].size && rb < ra)) begin
        note.winner = rb;
        note.loser  = ra;
      end else begin
        note.loser = rb;
      end
      note.written = note.winner;
      if (last_commit.valid && last_commit.linked && cycle - last_commit.cycle <= 2 &&
          note.loser == last_commit.winner) begin
        count(HAZARD_WINNER_LINKED);
      end
      last_union = note;
      linked_loser[int'(note.loser)] = cycle;
      loser_order.push_back(note.loser);
    end
    last_commit = note;
  endfunction

  // bench process: handshakes, responses, monitors and the next requests
  always @(posedge clk) begin
    response_t finds[$];
    response_t commits[$];
    response_t item;
    logic [Lanes-1:0] taken;
    int unsigned commits_open;
    int unsigned dirty_count;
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
          busy_tag[l][drive_tag[l]] = 1'b1;
          open_req[l][drive_tag[l]] = drive_req[l];
          open_cycle[l][drive_tag[l]] = cycle;
          open_peel[l][drive_tag[l]] = ctrl.phase == PHASE_PEEL;
          open_buffered[l][drive_tag[l]] = in_buffer(drive_req[l].a);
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
        note_response(finds[i].lane, finds[i].tag);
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
        note_response(commits[i].lane, commits[i].tag);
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

      // buffer occupancy and turnover
      dirty_count = $countones(buffer_valid & (buffer_dirty | buffer_pending));
      if (dirty_count > BufferDepth - UrgentFree) begin
        count(HAZARD_BUFFER_URGENT);
      end
      if (dirty_count > dirty_peak) begin
        dirty_peak = dirty_count;
      end
      if (&(buffer_valid & (buffer_dirty | buffer_pending))) begin
        count(HAZARD_BUFFER_DIRTY);
      end
      for (int e = 0; e < BufferDepth; e++) begin
        if (buffer_valid[e] && held_seen[e] && held_vertex[e] != buffer_vertex[e]) begin
          count(HAZARD_ENTRY_REUSED);
        end
        if (held_valid[e] && !in_buffer(held_vertex[e]) && cycle > clear_cycle + 2) begin
          left_buffer[int'(held_vertex[e])] = cycle;
        end
      end
      for (int e = 0; e < BufferDepth; e++) begin
        held_valid[e] = buffer_valid[e];
        if (buffer_valid[e]) begin
          held_seen[e]   = 1'b1;
          held_vertex[e] = buffer_vertex[e];
        end
      end

      // an abort drops every open request
      if (ctrl.abort === 1'b1) begin
        commits_open = 0;
        for (int l = 0; l < Lanes; l++) begin
          for (int t = 0; t < TagCount; t++) begin
            if (busy_tag[l][t] && open_req[l][t].op != UF_FIND) begin
              commits_open++;
            end
          end
        end
        if (commits_open != 0) begin
          count(HAZARD_ABORT_OPEN);
        end
        if (last_commit.valid && cycle - last_commit.cycle <= 1) begin
          count(HAZARD_ABORT_COMMIT);
        end
        if (|(buffer_valid & buffer_dirty)) begin
          count(HAZARD_ABORT_DIRTY);
        end
        forget_commits();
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

      // a clear starts the table afresh
      if (ctrl.clear === 1'b1) begin
        if (|(buffer_valid & buffer_dirty)) begin
          count(HAZARD_CLEAR_DIRTY);
        end
        forget_commits();
        held_valid  = '0;
        held_seen   = '0;
        clear_cycle = cycle;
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
    $display("tb_uf: hazards of %s in %0d cycles, by column:%s", name, cycle - cycle_mark,
             hazard_line(hazards_mark));
    hazards_mark = hazards;
    cycle_mark   = cycle;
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

  // abort pulse with the lanes dropped, and the unit idle within its bound
  task automatic abort_and_idle();
    int unsigned idle_wait;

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
  endtask

  // abort in the middle of traffic, then clear
  task automatic abort_case();
    int unsigned start_errors;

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
    abort_and_idle();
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

  // fresh vertices of a window, in order from a random start
  function automatic int unsigned take_fresh(ref int unsigned next);
    int unsigned v;
    v = next % Vertices;
    next++;
    return v;
  endfunction

  function automatic int unsigned recent_loser(int unsigned back);
    return int'(loser_order[loser_order.size()-1-back]);
  endfunction

  // the phase moves on in the cycle after the table is idle
  task automatic enter_peel();
    drain();
    ctrl.phase <= PHASE_PEEL;
  endtask

  // claims through the latest loser, then peel updates of the latest losers on every lane, each
  // met again by a claim and a peel
  task automatic peel_losers(int unsigned losers);
    int unsigned v;

    if (loser_order.size() != 0) begin
      for (int l = 0; l < Lanes; l++) begin
        issue(l, UF_CLAIM, recent_loser(0));
      end
    end
    for (int i = 0; i < losers && i < loser_order.size(); i++) begin
      v = recent_loser(i);
      issue(i % Lanes, UF_PEEL, v, 0, 1'b1, 1'b1);
      issue((i + 1) % Lanes, UF_PEEL, v, 0, 1'b0, 1'b1);
      issue((i + 2) % Lanes, UF_CLAIM, v);
      issue((i + 3) % Lanes, UF_PEEL, model_find(v), 0, 1'($urandom_range(1)), 1'b1);
    end
  endtask

  // Aborts at a random cycle up to latest cycles into the traffic, waits for idle and clears at
  // once. With quiet set, no request follows for QuietAfterClear cycles, so that a late write is
  // seen at the bank.
  task automatic abort_traffic(int unsigned latest, bit quiet);
    int unsigned writes_before_clear;

    late_writes = 0;
    late_responses = 0;
    step($urandom_range(latest, 1));
    abort_and_idle();
    ctrl.phase <= PHASE_CLEAR;
    ctrl.clear <= 1'b1;
    @(posedge clk);
    ctrl.clear <= 1'b0;
    ctrl.phase <= PHASE_SEED;
    model_reset();
    writes_before_clear = late_writes;
    if (quiet) begin
      step(QuietAfterClear);
    end
    expect_true(writes_before_clear == 0, $sformatf(
                "abort: %0d writes between the abort and the clear", writes_before_clear), 0, 0);
    expect_true(late_writes == writes_before_clear, $sformatf(
                "abort: %0d writes after the clear", late_writes - writes_before_clear), 0, 0);
    expect_true(late_responses == 0, $sformatf(
                "abort: %0d responses after the abort", late_responses), 0, 0);
    watch_writes = 1'b0;
    dropped = 1'b0;
  endtask

  // every vertex of the window reads as a singleton after its clear
  task automatic probe_fresh(const ref int unsigned used[$]);
    for (int i = 0; i < used.size(); i++) begin
      issue(i % Lanes, UF_FIND, used[i]);
    end
    drain();
  endtask

  // Unions that start from the loser of the union before, then from its winner. One rung is
  // issued every stagger cycles, each on the next lane, because rungs queued on one lane would
  // overtake the chain.
  task automatic ladder(int unsigned base, int unsigned stagger);
    int unsigned chain[$];

    // pairs p = base + 2k and q = p + 1; rung k unites q of pair k with p of pair k + 1
    for (int k = 0; k < 24; k++) begin
      issue(k % Lanes, UF_UNITE, base + 2 * k, base + 2 * k + 1);
    end
    drain();
    for (int k = 0; k < 23; k++) begin
      if (k % 2 == 0) begin
        issue(k % Lanes, UF_UNITE, base + 2 * k + 1, base + 2 * k + 2);
      end else begin
        issue(k % Lanes, UF_UNITE, base + 2 * k + 2, base + 2 * k + 1);
      end
      step(stagger);
    end
    drain();
    expect_true(model[model_find(base)].size == 48, "ladder: cluster of 48", 0, 0);

    // Clusters of 1, 2, 4, 8 and 16 vertices, each with a lower root than the one before, so
    // that every rung links the winner of the rung before.
    chain = {};
    for (int k = 4; k >= 0; k--) begin
      chain.push_back(base + 60 + 20 * (4 - k));
    end
    for (int width = 1; width < 16; width = width * 2) begin
      for (int k = 0; k < 5; k++) begin
        for (int i = 0; i + width < (1 << (4 - k)); i = i + 2 * width) begin
          issue((i / (2 * width) + k) % Lanes, UF_UNITE, chain[k] + i, chain[k] + i + width);
        end
      end
      drain();
    end
    for (int r = 0; r < 4; r++) begin
      issue(r % Lanes, UF_UNITE, chain[4-r] + (1 << r) - 1, chain[3-r] + 1);
      step(stagger);
    end
    drain();
    expect_true(model[model_find(chain[0])].size == 31, "ladder: cluster of 31", 0, 0);
  endtask

  task automatic ladder_case();
    int unsigned start_errors;

    start_errors = errors;
    new_window();
    set_phase(PHASE_GROW);
    issue_percent = 100;
    ladder(100, 1);
    ladder(300, 2);
    ladder(500, 0);

    // the latest losers are peeled as soon as the phase allows
    enter_peel();
    peel_losers(8);
    drain();
    finish_case("ladder of unions through the last loser and winner", start_errors);
  endtask

  // many distinct roots, with unions that come back to roots from a few dozen commits before
  task automatic turnover_case(int unsigned rounds);
    int unsigned start_errors;
    int unsigned next;
    int unsigned made[$];
    int unsigned choice;
    int unsigned a;

    start_errors = errors;
    new_window();
    set_phase(PHASE_GROW);
    issue_percent = 100;
    next = $urandom_range(Vertices - 1);
    made = {};
    for (int i = 0; i < rounds; i++) begin
      for (int l = 0; l < Lanes; l++) begin
        choice = $urandom_range(99);
        if (made.size() < 24 || choice < 45) begin
          a = take_fresh(next);
          issue(l, UF_UNITE, a, take_fresh(next));
          made.push_back(a);
        end else if (choice < 80) begin
          issue(l, UF_UNITE, made[made.size()-1-$urandom_range(23, 6)], take_fresh(next));
        end else if (choice < 90) begin
          issue(l, UF_UNITE, made[made.size()-1-$urandom_range(23, 6)],
                made[made.size()-1-$urandom_range(23, 6)]);
        end else begin
          issue(l, UF_FIND, made[made.size()-1-$urandom_range(23, 0)]);
        end
      end
    end
    enter_peel();
    peel_losers(12);
    drain();
    new_window();
    probe_fresh(made);
    finish_case($sformatf("buffer turnover (%0d rounds)", rounds), start_errors);
  endtask

  // A few vertices hammered from every lane. A vertex of the set is now and then replaced by a
  // fresh one, so that unions keep linking distinct roots. A window ends normally (ending 0) or by
  // an abort in seed, growth or peel.
  task automatic hot_window(int unsigned size, int unsigned rounds, int unsigned ending, bit quiet);
    int unsigned next;
    int unsigned hot[$];
    int unsigned used[$];
    int unsigned pool[$];
    int unsigned choice;
    int unsigned x;

    new_window();
    issue_percent = 100;
    next = $urandom_range(Vertices - 1);
    hot = {};
    for (int i = 0; i < size; i++) begin
      hot.push_back(take_fresh(next));
    end
    used = hot;

    // seeds and finds on the set
    for (int i = 0; i < size / 2; i++) begin
      issue(i % Lanes, UF_SEED, hot[i]);
      issue((i + 1) % Lanes, UF_FIND, hot[i]);
      issue((i + 2) % Lanes, UF_FIND, hot[(i+1)%size]);
    end
    if (ending == EndSeed) begin
      abort_traffic(4, quiet);
      probe_fresh(used);
      return;
    end
    drain();

    set_phase(PHASE_GROW);
    for (int i = 0; i < rounds; i++) begin
      for (int l = 0; l < Lanes; l++) begin
        if ($urandom_range(99) < 10) begin
          x = take_fresh(next);
          hot[$urandom_range(size-1)] = x;
          used.push_back(x);
        end
        choice = $urandom_range(99);
        if (choice < 60) begin
          issue(l, UF_UNITE, hot[$urandom_range(size-1)], hot[$urandom_range(size-1)]);
        end else if (choice < 68) begin
          issue(l, UF_UNITE, hot[$urandom_range(size-1)], BoundaryVertex);
        end else begin
          issue(l, UF_FIND, hot[$urandom_range(size-1)]);
        end
      end
    end
    if (ending == EndGrow) begin
      abort_traffic(rounds, quiet);
      probe_fresh(used);
      return;
    end

    // growth ends with a union of a fresh vertex, which the first claims of peel climb through
    drain();
    x = take_fresh(next);
    used.push_back(x);
    issue(0, UF_UNITE, x, hot[0]);

    // peel updates and claims on the latest losers, their roots and the set
    enter_peel();
    pool = hot;
    for (int i = 0; i < size && i < loser_order.size(); i++) begin
      pool.push_back(recent_loser(i));
      pool.push_back(model_find(recent_loser(i)));
    end
    peel_losers(4);
    for (int i = 0; i < rounds / 2; i++) begin
      for (int l = 0; l < Lanes; l++) begin
        choice = $urandom_range(99);
        x = pool[$urandom_range(pool.size()-1)];
        if (choice < 35) begin
          issue(l, UF_CLAIM, x);
        end else if (choice < 80) begin
          issue(l, UF_PEEL, x, 0, 1'($urandom_range(1)), 1'($urandom_range(1)));
        end else begin
          issue(l, UF_FIND, x);
        end
      end
    end
    if (ending == EndPeel) begin
      abort_traffic(rounds / 2, quiet);
    end else begin
      drain();
      new_window();
    end
    probe_fresh(used);
  endtask

  task automatic hot_case(int unsigned windows, int unsigned rounds);
    int unsigned start_errors;

    start_errors = errors;
    for (int w = 0; w < windows; w++) begin
      hot_window(4 + $urandom_range(4), rounds, w % 4, 1'(w / 4 % 2));
    end
    finish_case($sformatf("hot set (%0d windows of %0d rounds)", windows, rounds), start_errors);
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
    for (int k = 0; k < HAZARD_KINDS; k++) begin
      hazards[k] = 0;
      hazards_mark[k] = 0;
    end
    cycle_mark = 0;
    clear_cycle = 0;
    dirty_peak = 0;
    held_valid = '0;
    held_seen = '0;
    peel_loser_gap_min = '1;
    claim_union_gap_min = '1;
    forget_commits();
    for (int l = 0; l < Lanes; l++) begin
      drive_tag[l] = '0;
      drive_req[l] = '{op: UF_FIND, a: '0, b: '0, peel: '0};
      for (int t = 0; t < TagCount; t++) begin
        busy_tag[l][t] = 1'b0;
      end
    end
    model_reset();
    trace = $test$plusargs("uf_trace");
    if (!$value$plusargs("uf_hot_windows=%d", hot_windows)) begin
      hot_windows = 48;
    end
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
    ladder_case();
    turnover_case(200);
    hot_case(hot_windows, 40);
    random_case(600);

    $display("tb_uf: %0d responses, %0d checks, longest unite %0d cycles, %0d compression writes",
             responses, checks, unite_latency_max, compress_writes);
    expect_true(unite_latency_max <= UniteBound, "unite bound", 0, 0);
    $display("tb_uf: hazards in %0d cycles", cycle);
    for (int k = 0; k < HAZARD_KINDS; k++) begin
      $display("tb_uf: %2d %6d %s", k, hazards[k], hazard_name(hazard_e'(k)));
    end
    $display("tb_uf: shortest gap from a loser's link to its peel %0d cycles, union to claim %0d",
             peel_loser_gap_min, claim_union_gap_min);
    $display("tb_uf: at most %0d of %0d buffer entries dirty or in write-back", dirty_peak,
             BufferDepth);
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
