module tb_peel;
  import sar_pkg::*;

  localparam int unsigned MaxCycles = 3_000_000;
  localparam int unsigned PeelTimeout = 200_000;
  localparam int unsigned ReportedErrors = 20;
  localparam int Boundary = BoundaryVertex;
  localparam int RoundEdges = EdgesPerRound;
  parameter int RandomWindows = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  sar_ctrl_if ctrl ();
  sar_seedrd_if seeds ();
  sar_vtx_if vtx ();
  sar_uf_if #(.LANES(Contexts)) uf ();
  sar_corr_if corr ();
  sar_carry_if carry ();
  sar_csr_if csr ();

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [RecordWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;

  sar_peel u_peel (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.peel),
      .seeds(seeds.reader),
      .vtx(vtx.client),
      .uf(uf.client),
      .corr(corr.src)
  );

  sar_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.commit),
      .corr(corr.sink),
      .carry(carry.src),
      .csr(csr.commit),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast)
  );

  int unsigned errors = 0;
  int unsigned windows = 0;
  int unsigned records_checked = 0;
  int unsigned edges_checked = 0;

  function automatic void fail_check(string text);
    errors++;
    if (errors <= ReportedErrors) begin
      $error("%s", text);
    end
  endfunction

  function automatic logic [255:0] random_bits();
    logic [255:0] bits;
    for (int n = 0; n < 8; n++) begin
      bits[32*n+:32] = $urandom;
    end
    return bits;
  endfunction

  // lattice of the specification, derived here from the plaquettes
  int check_qubits[Checks][$];
  int qubit_checks[Qubits][$];
  int hook_qubit_of[Checks];
  int partner_of[Checks];

  function automatic void build_lattice();
    for (int c = 0; c < Checks; c++) begin
      int i = c / 6;
      int s = c % 6;
      int j = 2 * s + 1 + (i % 2);
      int rows[4] = '{i - 1, i - 1, i, i};
      int cols[4] = '{j - 1, j, j - 1, j};
      for (int n = 0; n < 4; n++) begin
        if (rows[n] >= 0 && rows[n] <= 12 && cols[n] >= 0 && cols[n] <= 12) begin
          check_qubits[c].push_back(13 * rows[n] + cols[n]);
          qubit_checks[13*rows[n]+cols[n]].push_back(c);
        end
      end
    end
    for (int c = 0; c < Checks; c++) begin
      int i = c / 6;
      int s = c % 6;
      int j = 2 * s + 1 + (i % 2);
      int q = (i <= 12) ? 13 * i + j - 1 : 13 * 12 + j - 1;
      hook_qubit_of[c] = q;
      partner_of[c] = -1;
      for (int n = 0; n < qubit_checks[q].size(); n++) begin
        if (qubit_checks[q][n] != c) begin
          partner_of[c] = qubit_checks[q][n];
        end
      end
    end
  endfunction

  // window graph
  int rounds;
  bit top_open;
  bit edge_exists[Edges];
  int edge_lo[Edges];
  int edge_hi[Edges];
  int edge_qubit_of[Edges];
  int incident[Vertices][$];
  bit grown[Edges];
  bit defect[Vertices];
  int root_of[Vertices];
  bit claimed[Vertices];
  bit reached[Vertices];
  int seed_q[$];

  function automatic coord_t coord_of(int v);
    coord_t c;
    c.round = round_t'(v / Checks);
    c.row   = 4'((v % Checks) / 6);
    c.slot  = 3'(v % 6);
    return c;
  endfunction

  function automatic int index_of(coord_t c);
    return int'(c.round) * Checks + int'(c.row) * 6 + int'(c.slot);
  endfunction

  function automatic edge_ref_t ref_of(int a);
    edge_ref_t e;
    int k = a % RoundEdges;
    e.round = round_t'(a / RoundEdges);
    if (k < 169) begin
      e.kind = EDGE_SPACE;
      e.row  = 4'(k / 13);
      e.col  = 4'(k % 13);
    end else if (k < 253) begin
      e.kind = EDGE_TIME;
      e.row  = 4'((k - 169) / 6);
      e.col  = 4'((k - 169) % 6);
    end else begin
      e.kind = EDGE_DIAG;
      e.row  = 4'((k - 253) / 6);
      e.col  = 4'((k - 253) % 6);
    end
    return e;
  endfunction

  function automatic int addr_of(edge_ref_t e);
    int base = int'(e.round) * RoundEdges;
    unique case (e.kind)
      EDGE_SPACE: return base + 13 * int'(e.row) + int'(e.col);
      EDGE_TIME: return base + 169 + 6 * int'(e.row) + int'(e.col);
      default: return base + 253 + 6 * int'(e.row) + int'(e.col);
    endcase
  endfunction

  function automatic int other_end(int a, int v);
    return (edge_lo[a] == v) ? edge_hi[a] : edge_lo[a];
  endfunction

  function automatic void build_window(int k_rounds, bit open_top);
    rounds   = k_rounds;
    top_open = open_top;
    for (int a = 0; a < Edges; a++) begin
      edge_exists[a] = 1'b0;
      grown[a] = 1'b0;
      edge_qubit_of[a] = -1;
    end
    for (int v = 0; v < Vertices; v++) begin
      incident[v].delete();
      defect[v]  = 1'b0;
      root_of[v] = v;
      claimed[v] = 1'b0;
      reached[v] = 1'b0;
    end
    seed_q.delete();
    seeds.count = '0;
    for (int t = 0; t < rounds; t++) begin
      for (int k = 0; k < RoundEdges; k++) begin
        int a = t * RoundEdges + k;
        int lo;
        int hi;
        int q = -1;
        if (k < 169) begin
          q  = k;
          lo = t * Checks + qubit_checks[q][0];
          hi = (qubit_checks[q].size() == 2) ? t * Checks + qubit_checks[q][1] : Boundary;
        end else if (k < 253) begin
          lo = t * Checks + k - 169;
          if (t + 1 < rounds) begin
            hi = (t + 1) * Checks + k - 169;
          end else if (top_open) begin
            hi = Boundary;
          end else begin
            continue;
          end
        end else begin
          int c = k - 253;
          q  = hook_qubit_of[c];
          lo = t * Checks + c;
          if (t + 1 == rounds) begin
            if (!top_open) begin
              continue;
            end
            hi = Boundary;
          end else begin
            hi = (partner_of[c] < 0) ? Boundary : (t + 1) * Checks + partner_of[c];
          end
        end
        edge_exists[a] = 1'b1;
        edge_lo[a] = lo;
        edge_hi[a] = hi;
        edge_qubit_of[a] = q;
        incident[lo].push_back(a);
        if (hi != Boundary) begin
          incident[hi].push_back(a);
        end
      end
    end
    for (int v = 0; v < Vertices; v++) begin
      if (incident[v].size() > IncidentSlots) begin
        fail_check($sformatf("vertex %0d has %0d incident edges", v, incident[v].size()));
      end
    end
  endfunction

  // partition from the grown edges, root of each cluster picked at random, seeds sorted
  int comp[Vertices];
  int comp_members[int][$];
  bit comp_boundary[int];

  function automatic int find_comp(int v);
    while (comp[v] != v) begin
      comp[v] = comp[comp[v]];
      v = comp[v];
    end
    return v;
  endfunction

  function automatic void partition();
    comp_members.delete();
    comp_boundary.delete();
    for (int v = 0; v < Vertices; v++) begin
      comp[v] = v;
    end
    for (int a = 0; a < Edges; a++) begin
      if (edge_exists[a] && grown[a] && edge_hi[a] != Boundary) begin
        int x = find_comp(edge_lo[a]);
        int y = find_comp(edge_hi[a]);
        if (x != y) begin
          comp[x] = y;
        end
      end
    end
    for (int v = 0; v < Vertices; v++) begin
      int r = find_comp(v);
      comp_members[r].push_back(v);
    end
    for (int a = 0; a < Edges; a++) begin
      if (edge_exists[a] && grown[a] && edge_hi[a] == Boundary) begin
        comp_boundary[find_comp(edge_lo[a])] = 1'b1;
      end
    end
  endfunction

  function automatic void finish_window();
    foreach (comp_members[r]) begin
      int pick = comp_members[r][$urandom_range(comp_members[r].size()-1)];
      for (int n = 0; n < comp_members[r].size(); n++) begin
        root_of[comp_members[r][n]] = pick;
      end
    end
    seed_q.delete();
    for (int v = 0; v < Vertices; v++) begin
      if (defect[v]) begin
        seed_q.push_back(v);
      end
    end
    seeds.count = DefectCountWidth'(seed_q.size());
  endfunction

  // random clusters grown from random starts, made even unless they reach the boundary
  function automatic void random_clusters(int clusters, int max_size, int boundary_pct,
                                          int cycle_pct, int defect_pct);
    int owner[Vertices];
    for (int v = 0; v < Vertices; v++) begin
      owner[v] = -1;
    end
    for (int cl = 0; cl < clusters; cl++) begin
      int members[$];
      int size = $urandom_range(max_size, 1);
      int start = $urandom_range(rounds * Checks - 1);
      int tries = 0;
      if (owner[start] != -1) begin
        continue;
      end
      owner[start] = cl;
      members.push_back(start);
      while (members.size() < size && tries < 30 * size) begin
        int u = members[$urandom_range(members.size()-1)];
        int a = incident[u][$urandom_range(incident[u].size()-1)];
        int w = other_end(a, u);
        tries++;
        if (w != Boundary && owner[w] == -1) begin
          owner[w] = cl;
          members.push_back(w);
          grown[a] = 1'b1;
        end
      end
      foreach (members[n]) begin
        for (int m = 0; m < incident[members[n]].size(); m++) begin
          int a = incident[members[n]][m];
          int w = other_end(a, members[n]);
          if (w != Boundary && owner[w] == cl && !grown[a] && $urandom_range(99) < cycle_pct) begin
            grown[a] = 1'b1;
          end
        end
      end
      if ($urandom_range(99) < boundary_pct) begin
        int links = $urandom_range(2, 1);
        for (int n = 0; n < 40 && links > 0; n++) begin
          int u = members[$urandom_range(members.size()-1)];
          int a = incident[u][$urandom_range(incident[u].size()-1)];
          if (edge_hi[a] == Boundary && !grown[a]) begin
            grown[a] = 1'b1;
            links--;
          end
        end
      end
    end
    partition();
    foreach (comp_members[r]) begin
      int count = 0;
      int size = comp_members[r].size();
      bit bnd = comp_boundary.exists(r);
      if (size == 1 && !bnd) begin
        continue;
      end
      for (int n = 0; n < comp_members[r].size(); n++) begin
        defect[comp_members[r][n]] = $urandom_range(99) < defect_pct;
        count += int'(defect[comp_members[r][n]]);
      end
      if (count == 0) begin
        defect[comp_members[r][0]] = 1'b1;
        count = 1;
      end
      if (count % 2 == 1 && !bnd) begin
        for (int n = 0; n < comp_members[r].size(); n++) begin
          if (!defect[comp_members[r][n]] || count == size) begin
            defect[comp_members[r][n]] = !defect[comp_members[r][n]];
            break;
          end
        end
      end
    end
    finish_window();
  endfunction

  // reference search and peel, written from the specification
  bit corr_ref[Edges];
  bit corr_dut[Edges];
  bit expect_fail;
  int searched_vertices;

  function automatic void reference();
    bit seen[Vertices];
    bit root_done[Vertices];
    int tree_edge[Vertices];
    int tree_parent[Vertices];
    expect_fail = 1'b0;
    searched_vertices = 0;
    for (int a = 0; a < Edges; a++) begin
      corr_ref[a] = 1'b0;
    end
    foreach (seed_q[n]) begin
      int s = seed_q[n];
      int list[$];
      bit residual[$];
      int link = -1;
      int link_pos = -1;
      if (root_done[root_of[s]]) begin
        continue;
      end
      root_done[root_of[s]] = 1'b1;
      list.push_back(s);
      seen[s] = 1'b1;
      for (int i = 0; i < list.size(); i++) begin
        int v = list[i];
        for (int m = 0; m < incident[v].size(); m++) begin
          int a = incident[v][m];
          int w = other_end(a, v);
          if (!grown[a]) begin
            continue;
          end
          if (w == Boundary) begin
            if (link < 0) begin
              link = a;
              link_pos = i;
            end
          end else if (!seen[w]) begin
            seen[w] = 1'b1;
            tree_edge[w] = a;
            tree_parent[w] = i;
            list.push_back(w);
          end
        end
      end
      searched_vertices += list.size();
      if (list.size() > StackDepth) begin
        expect_fail = 1'b1;
      end
      foreach (list[i]) begin
        residual.push_back(defect[list[i]]);
      end
      for (int i = list.size() - 1; i >= 1; i--) begin
        if (residual[i]) begin
          corr_ref[tree_edge[list[i]]] ^= 1'b1;
          residual[tree_parent[list[i]]] ^= 1'b1;
        end
      end
      if (residual[0]) begin
        if (link < 0) begin
          fail_check($sformatf("test error: odd cluster of seed %0d without a boundary link", s));
        end else begin
          int p = link_pos;
          corr_ref[link] ^= 1'b1;
          while (p != 0) begin
            corr_ref[tree_edge[list[p]]] ^= 1'b1;
            p = tree_parent[list[p]];
          end
        end
      end
    end
  endfunction

  // expected record and carry from the reference correction
  function automatic void expected_commit(output qubit_mask_t flips,
                                          output check_mask_t carry_bits);
    flips = '0;
    carry_bits = '0;
    for (int a = 0; a < Edges; a++) begin
      if (corr_ref[a]) begin
        int t = a / RoundEdges;
        int k = a % RoundEdges;
        if (edge_qubit_of[a] >= 0 && (t <= 12 || !top_open)) begin
          flips[edge_qubit_of[a]] ^= 1'b1;
        end
        if (top_open && t == 12 && k >= 169 && edge_hi[a] != Boundary) begin
          carry_bits[edge_hi[a]-13*Checks] ^= 1'b1;
        end
      end
    end
  endfunction

  // defect store

  always @(posedge clk) begin
    if (seeds.req) begin
      if (int'(seeds.index) < seed_q.size()) begin
        seeds.rdata <= coord_of(seed_q[seeds.index]);
      end else begin
        seeds.rdata <= coord_t'(random_bits());
      end
    end
  end

  // incident-edge server: in order, random latency and ready
  int vtx_ready_pct = 80;
  int vtx_latency_max = 3;
  int vtx_latency_min = 1;

  typedef struct {
    int v;
    tag_t tag;
    longint unsigned due;
  } vtx_job_t;

  vtx_job_t vtx_jobs[$];
  longint unsigned vtx_last_due = 0;

  always @(posedge clk) begin
    vtx.rsp_valid <= 1'b0;
    if (vtx_jobs.size() != 0 && vtx_jobs[0].due <= cycle) begin
      automatic vtx_job_t job = vtx_jobs.pop_front();
      automatic int left = incident[job.v].size();
      automatic int next = 0;
      vtx.rsp_valid <= 1'b1;
      vtx.rsp_tag   <= job.tag;
      for (int s = 0; s < IncidentSlots; s++) begin
        automatic incident_t slot;
        slot = incident_t'(random_bits());
        slot.valid = 1'b0;
        if (left > 0 && $urandom_range(IncidentSlots - s - 1) < left) begin
          automatic int a = incident[job.v][next];
          automatic int w = other_end(a, job.v);
          slot.valid = 1'b1;
          slot.edge_ref = ref_of(a);
          slot.other_boundary = w == Boundary;
          if (w != Boundary) begin
            slot.other = coord_of(w);
          end
          slot.state.grown = grown[a];
          next++;
          left--;
        end
        vtx.rsp_edges[s] <= slot;
      end
    end
    if (vtx.req_valid && vtx.req_ready) begin
      automatic vtx_job_t job;
      automatic
      longint unsigned
      due = cycle + longint'($urandom_range(
          vtx_latency_max, vtx_latency_min
      ));
      if (due < vtx_last_due) begin
        due = vtx_last_due;
      end
      job.v = index_of(vtx.req_vertex);
      job.tag = vtx.req_tag;
      job.due = due;
      vtx_last_due = due;
      if (vtx.req_expand) begin
        fail_check("incident-edge query with expand");
      end
      if (job.v >= rounds * Checks) begin
        fail_check($sformatf("query of vertex %0d outside the window", job.v));
        job.v = 0;
      end
      vtx_jobs.push_back(job);
    end
    vtx.req_ready <= $urandom_range(99) < vtx_ready_pct;
  end

  // root-table lanes: each operation lands when it responds, in any order within a lane
  int uf_ready_pct = 80;
  int uf_latency_max = 10;
  int uf_latency_min = 1;
  bit uf_in_order = 1'b0;

  typedef struct {
    uf_op_e op;
    int a;
    tag_t tag;
    peel_update_t peel;
    longint unsigned due;
  } uf_job_t;

  uf_job_t uf_jobs[Contexts][$];

  always @(posedge clk) begin
    for (int l = 0; l < Contexts; l++) begin
      automatic int due_jobs[$];
      uf.rsp_valid[l] <= 1'b0;
      for (int n = 0; n < uf_jobs[l].size(); n++) begin
        if (uf_jobs[l][n].due <= cycle && (!uf_in_order || n == 0)) begin
          due_jobs.push_back(n);
        end
      end
      if (due_jobs.size() != 0) begin
        automatic int n = due_jobs[$urandom_range(due_jobs.size()-1)];
        automatic uf_job_t job = uf_jobs[l][n];
        automatic uf_rsp_t rsp;
        rsp = uf_rsp_t'(random_bits());
        uf_jobs[l].delete(n);
        rsp.root_a = vertex_t'(root_of[job.a]);
        rsp.self_a.reached = reached[job.a];
        rsp.self_a.defect = defect[job.a];
        unique case (job.op)
          UF_FIND: ;
          UF_CLAIM: begin
            rsp.was_claimed = claimed[root_of[job.a]];
            claimed[root_of[job.a]] = 1'b1;
          end
          UF_PEEL: begin
            if (job.peel.set_reached) begin
              reached[job.a] = 1'b1;
            end
            if (job.peel.toggle_residual) begin
              fail_check("residual toggle requested");
            end
          end
          default: fail_check($sformatf("operation %s on a peel lane", job.op.name()));
        endcase
        uf.rsp_valid[l] <= 1'b1;
        uf.rsp_tag[l] <= job.tag;
        uf.rsp[l] <= rsp;
      end
      if (uf.req_valid[l] && uf.req_ready[l]) begin
        automatic uf_job_t job;
        job.op = uf.req_op[l];
        job.a = int'(uf.req_a[l]);
        job.tag = uf.req_tag[l];
        job.peel = uf.req_peel[l];
        job.due = cycle + longint'($urandom_range(uf_latency_max, uf_latency_min));
        if (job.a >= Vertices) begin
          fail_check($sformatf("root-table request for vertex %0d", job.a));
          job.a = 0;
        end
        uf_jobs[l].push_back(job);
      end
      uf.req_ready[l] <= $urandom_range(99) < uf_ready_pct;
    end
  end

  // correction edges seen on the way to commit
  int emitted = 0;

  always @(posedge clk) begin
    if (rst_n && corr.valid) begin
      automatic int a = addr_of(corr.edge_ref);
      emitted++;
      if (a < 0 || a >= Edges || !edge_exists[a] || !grown[a]) begin
        fail_check($sformatf("emitted edge %0d is not a grown edge of the window", a));
      end else begin
        corr_dut[a] ^= 1'b1;
      end
    end
  end

  // record sink
  record_t expected_q[$];
  bit expected_timed_q[$];
  int sink_ready_pct = 70;
  bit sink_stall = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tready <= 1'b0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        if (expected_q.size() == 0) begin
          fail_check("record with none expected");
        end else begin
          automatic record_t want = expected_q.pop_front();
          automatic bit timed = expected_timed_q.pop_front();
          automatic record_t got = record_t'(m_axis_tdata);
          records_checked++;
          if (got !== want) begin
            fail_check($sformatf("record\n got  %h\n want %h", got, want));
          end
          if (m_axis_tlast !== want.last) begin
            fail_check("tlast differs from the record");
          end
          if (!csr.rec_taken || csr.rec_failed !== want.failed || csr.rec_cause !== want.cause ||
              csr.rec_timed !== timed) begin
            fail_check("rec_taken fields differ from the record");
          end
        end
      end else if (csr.rec_taken) begin
        fail_check("rec_taken without a handshake");
      end
      m_axis_tready <= !sink_stall && $urandom_range(99) < sink_ready_pct;
    end
  end

  // sequencing, as sar_seq would drive it
  task automatic set_shape();
    ctrl.top_open   = top_open;
    ctrl.last_round = round_t'(rounds - 1);
  endtask

  task automatic run_peel(output int cycles, output bit failed, input int abort_after = -1);
    longint unsigned start;
    bit done = 1'b0;
    failed = 1'b0;
    for (int a = 0; a < Edges; a++) begin
      corr_dut[a] = 1'b0;
    end
    set_shape();
    @(negedge clk);
    ctrl.phase = PHASE_PEEL;
    ctrl.peel_start = 1'b1;
    start = cycle;
    @(negedge clk);
    ctrl.peel_start = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (ctrl.fail_peel) begin
        failed = 1'b1;
        done   = 1'b1;
      end else if (ctrl.peel_done) begin
        done = 1'b1;
      end else if (abort_after >= 0 && cycle - start >= longint'(abort_after)) begin
        done = 1'b1;
      end else if (cycle - start > PeelTimeout) begin
        fail_check("peel timed out");
        done = 1'b1;
      end
    end
    cycles = int'(cycle - start);
    if (failed || abort_after >= 0) begin
      @(negedge clk);
      ctrl.abort = 1'b1;
      @(negedge clk);
      ctrl.abort = 1'b0;
      repeat (16) @(negedge clk);
      if (!ctrl.peel_idle) begin
        fail_check("peel not idle 16 cycles after abort");
      end
    end else begin
      repeat (2) @(negedge clk);
      if (!ctrl.peel_idle) begin
        fail_check("peel not idle after peel_done");
      end
    end
  endtask

  task automatic commit(input bit failed, input cause_e cause);
    qubit_mask_t flips;
    check_mask_t carry_bits;
    record_t want;
    bit timed = 1'($urandom);
    bit seen_done = 1'b0;

    while (ctrl.queue_count == 2'd2) begin
      @(negedge clk);
    end
    expected_commit(flips, carry_bits);
    want = '0;
    want.flips = failed ? '0 : flips;
    for (int r = 0; r < QubitRows; r++) begin
      want.observable ^= want.flips[13*r];
    end
    want.failed = failed;
    want.cause = failed ? cause : CAUSE_NONE;
    want.final_window = !top_open;
    want.last = !top_open;
    want.generation = 4'($urandom);
    want.first_round = round_index_t'($urandom);
    want.rounds = top_open ? 5'd13 : 5'(rounds);

    @(negedge clk);
    ctrl.phase = PHASE_COMMIT;
    ctrl.commit_req = 1'b1;
    ctrl.rec_failed = failed;
    ctrl.rec_cause = cause;
    ctrl.rec_final = want.final_window;
    ctrl.rec_last = want.last;
    ctrl.rec_timed = timed;
    ctrl.rec_rounds = want.rounds;
    ctrl.rec_first_round = want.first_round;
    ctrl.rec_generation = want.generation;
    expected_q.push_back(want);
    expected_timed_q.push_back(timed);
    @(negedge clk);
    ctrl.commit_req = 1'b0;
    ctrl.rec_cause  = cause_e'($urandom_range(7));
    for (int n = 0; n < 4 && !seen_done; n++) begin
      @(posedge clk);
      if (ctrl.commit_done) begin
        seen_done = 1'b1;
        if (carry.valid !== (!failed && top_open)) begin
          fail_check($sformatf(
                     "carry valid %b for failed %b, top open %b", carry.valid, failed, top_open));
        end
        if (carry.valid && carry.mask !== carry_bits) begin
          fail_check($sformatf("carry\n got  %h\n want %h", carry.mask, carry_bits));
        end
      end else if (carry.valid) begin
        fail_check("carry without commit_done");
      end
    end
    if (!seen_done) begin
      fail_check("no commit_done");
    end
    @(negedge clk);
    ctrl.phase = PHASE_CLEAR;
    ctrl.clear = 1'b1;
    @(negedge clk);
    ctrl.clear = 1'b0;
    ctrl.phase = PHASE_IDLE;
  endtask

  task automatic compare_correction(string name);
    int diffs = 0;
    for (int a = 0; a < Edges; a++) begin
      if (corr_dut[a] != corr_ref[a]) begin
        diffs++;
        if (diffs <= 4) begin
          fail_check(
              $sformatf(
              "%s: edge %0d in correction %b, reference %b", name, a, corr_dut[a], corr_ref[a]));
        end
      end
      edges_checked += int'(corr_ref[a]);
    end
  endtask

  // one window: search, peel, check the correction, commit
  task automatic window(string name, output int cycles, input bit commit_failed = 1'b0,
                        input cause_e cause = CAUSE_NONE);
    bit failed;
    reference();
    run_peel(cycles, failed);
    windows++;
    if (failed != expect_fail) begin
      fail_check($sformatf("%s: peel failed %b, expected %b", name, failed, expect_fail));
    end
    if (failed) begin
      commit(1'b1, CAUSE_PEEL);
    end else begin
      compare_correction(name);
      commit(commit_failed, commit_failed ? cause : CAUSE_NONE);
    end
  endtask

  // directed windows
  int window_cycles;

  task automatic single_boundary(int t, int column);
    int q = 13 * $urandom_range(12) + column;
    int c = qubit_checks[q][0];
    int v = t * Checks + c;
    build_window(26, 1'b1);
    grown[t*RoundEdges+q] = 1'b1;
    defect[v] = 1'b1;
    partition();
    finish_window();
    window($sformatf("boundary qubit %0d in round %0d", q, t), window_cycles);
  endtask

  task automatic crossing(bit diagonal);
    int c;
    int a;
    int upper;
    build_window(26, 1'b1);
    do begin
      c = $urandom_range(Checks - 1);
    end while (diagonal && partner_of[c] < 0);
    a = 12 * RoundEdges + (diagonal ? 253 : 169) + c;
    upper = edge_hi[a];
    grown[a] = 1'b1;
    defect[12*Checks+c] = 1'b1;
    defect[upper] = 1'b1;
    partition();
    finish_window();
    window(diagonal ? "diagonal across the commit line" : "timelike across the commit line",
           window_cycles);
  endtask

  task automatic big_cluster();
    build_window(26, 1'b1);
    for (int t = 2; t < 9; t++) begin
      for (int k = 0; k < 253; k++) begin
        int a = t * RoundEdges + k;
        if (edge_hi[a] != Boundary && (t < 8 || k < 169)) begin
          grown[a] = 1'b1;
        end
      end
    end
    defect[2*Checks+5]  = 1'b1;
    defect[8*Checks+40] = 1'b1;
    partition();
    finish_window();
    window("cluster past the stack", window_cycles);
  endtask

  task automatic random_window(int clusters, int max_size, bit closed);
    int k = closed ? $urandom_range(26, 1) : 26;
    build_window(k, !closed);
    random_clusters(clusters, max_size, 40, 30, 35);
    window($sformatf("random window %0d", windows), window_cycles);
  endtask

  task automatic aborted_window();
    bit failed;
    build_window(26, 1'b1);
    random_clusters(8, 30, 40, 30, 35);
    reference();
    run_peel(window_cycles, failed, $urandom_range(60, 5));
    commit(1'b1, CAUSE_BUDGET);
  endtask

  initial begin
    automatic int total_cycles = 0;
    automatic int total_vertices = 0;
    automatic int tail_cycles = 0;
    automatic int tail_vertices = 0;
    automatic int tail_defects = 0;
    automatic int tail_worst = 0;

    ctrl.phase = PHASE_IDLE;
    ctrl.open = 1'b0;
    ctrl.peel_start = 1'b0;
    ctrl.abort = 1'b0;
    ctrl.clear = 1'b0;
    ctrl.commit_req = 1'b0;
    ctrl.rec_failed = 1'b0;
    ctrl.rec_cause = CAUSE_NONE;
    ctrl.rec_final = 1'b0;
    ctrl.rec_last = 1'b0;
    ctrl.rec_timed = 1'b0;
    ctrl.rec_rounds = '0;
    ctrl.rec_first_round = '0;
    ctrl.rec_generation = '0;
    vtx.req_ready = 1'b0;
    vtx.rsp_valid = 1'b0;
    uf.req_ready = '0;
    uf.rsp_valid = '0;

    build_lattice();
    build_window(26, 1'b1);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // commit rules
    single_boundary($urandom_range(12), 0);
    single_boundary($urandom_range(12), 12);
    single_boundary($urandom_range(25, 13), 0);
    crossing(1'b0);
    crossing(1'b1);
    build_window(20, 1'b0);
    random_clusters(12, 20, 40, 30, 35);
    window("final window", window_cycles);
    build_window(26, 1'b1);
    random_clusters(10, 20, 40, 30, 35);
    window("failed window", window_cycles, 1'b1, CAUSE_BUDGET);

    // two records held by a stalled master
    sink_stall = 1'b1;
    single_boundary(4, 0);
    crossing(1'b1);
    repeat (600) @(negedge clk);
    if (ctrl.queue_count != 2'd2 || csr.queued != 2'd2 || !m_axis_tvalid) begin
      fail_check($sformatf("stalled output holds %0d records", ctrl.queue_count));
    end
    sink_stall = 1'b0;

    // overflow and abort
    big_cluster();
    for (int n = 0; n < 10; n++) begin
      aborted_window();
    end

    // random windows, random handshakes and out-of-order responses
    for (int n = 0; n < RandomWindows; n++) begin
      vtx_ready_pct  = $urandom_range(100, 30);
      uf_ready_pct   = $urandom_range(100, 30);
      sink_ready_pct = $urandom_range(100, 10);
      random_window($urandom_range(20, 1), $urandom_range(60, 1), $urandom_range(3) == 0);
      total_cycles += window_cycles;
      total_vertices += searched_vertices;
    end

    // tail window at 0.1%: fixed latencies, every handshake ready
    vtx_ready_pct = 100;
    uf_ready_pct = 100;
    sink_ready_pct = 100;
    vtx_latency_min = 2;
    vtx_latency_max = 2;
    uf_latency_min = 4;
    uf_latency_max = 8;
    uf_in_order = 1'b1;
    for (int n = 0; n < 20; n++) begin
      build_window(26, 1'b1);
      random_clusters(16, 34, 40, 20, 14);
      window("tail window", window_cycles);
      tail_cycles += window_cycles;
      tail_vertices += searched_vertices;
      tail_defects += seed_q.size();
      if (window_cycles > tail_worst) begin
        tail_worst = window_cycles;
      end
    end

    repeat (20) @(negedge clk);
    if (expected_q.size() != 0) begin
      fail_check($sformatf("%0d records never left", expected_q.size()));
    end

    $display("peel: %0d windows, %0d correction edges, %0d records checked", windows,
             edges_checked, records_checked);
    $display("peel: random windows %0d cycles for %0d searched vertices", total_cycles,
             total_vertices);
    $display("peel: tail windows average %0d defects, %0d vertices, %0d cycles (worst %0d)",
             tail_defects / 20, tail_vertices / 20, tail_cycles / 20, tail_worst);
    $display("peel: %0.2f window cycles per searched vertex",
             real'(tail_cycles) / real'(tail_vertices));
    if (errors == 0) begin
      $display("PASS tb_peel");
    end else begin
      $error("FAIL tb_peel: %0d errors", errors);
    end
    $finish;
  end

endmodule
