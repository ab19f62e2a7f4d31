module tb_graph;
  import sar_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned ReportedErrors = 20;
  localparam int unsigned RandomQueries = 3000;
  localparam int unsigned RandomEdgeOps = 1500;
  localparam int unsigned PeelQueries = 400;
  localparam int unsigned AbortRuns = 8;
  localparam int unsigned AbortIdleLimit = 16;
  localparam int unsigned NoVertex = 32'hffff_ffff;
  localparam weight_table_t RandomWeights = 32'h2b3c_4d5e;
  localparam weight_table_t SecondWeights = 32'h9a17_6f31;

  // reference lattice, built from the specification's tables
  typedef struct {
    bit exists;
    edge_ref_t edge_ref;
    int unsigned lower;
    int unsigned upper;
    int unsigned edge_class;
    int qubit;
  } lattice_edge_t;

  typedef struct {
    int unsigned vertex;
    bit expand;
    tag_t tag;
  } vtx_request_t;

  typedef struct {
    edge_op_e op;
    edge_ref_t edge_ref;
    edge_state_t wdata;
    tag_t tag;
  } edge_request_t;

  logic clk;
  logic rst_n;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  lattice_edge_t lattice[Edges];
  int unsigned incident[Vertices][$];
  bit window_top_open;
  int unsigned window_rounds;

  edge_state_t model[Edges];
  weight_table_t model_weights;
  int unsigned fresh_seen[Edges];
  int unsigned fresh_total = 0;
  int unsigned vertex_responses = 0;
  int unsigned edge_responses = 0;
  int unsigned abort_idle_max = 0;

  vtx_request_t vtx_pending[2][$];
  edge_request_t edge_pending[Lanes][$];
  bit stop_traffic = 1'b0;

  semaphore vertex_port_lock = new(1);
  int unsigned region_vertices[$];
  int unsigned region_edges[$];

  sar_ctrl_if ctrl ();
  sar_csr_if csr ();
  sar_vtx_if grow_vtx ();
  sar_vtx_if peel_vtx ();
  sar_edge_if #(.PORTS(Lanes)) grow_edge ();

  sar_graph u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.graph),
      .csr(csr.graph),
      .grow_vtx(grow_vtx.server),
      .peel_vtx(peel_vtx.server),
      .grow_edge(grow_edge.server)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("watchdog: no end after %0d cycles", MaxCycles);
      $display("tb_graph: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // results
  function automatic void pass();
    passed++;
  endfunction

  function automatic void fail(string message);
    failed++;
    if (failed <= ReportedErrors) begin
      $error("%s", message);
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    if (condition) begin
      pass();
    end else begin
      fail(message);
    end
  endfunction

  // coordinates
  function automatic coord_t to_coord(int unsigned vertex);
    coord_t v;
    v.round = round_t'(vertex / Checks);
    v.row   = 4'((vertex % Checks) / CheckSlots);
    v.slot  = 3'((vertex % Checks) % CheckSlots);
    return v;
  endfunction

  function automatic int unsigned to_vertex(coord_t v);
    return Checks * int'(v.round) + CheckSlots * int'(v.row) + int'(v.slot);
  endfunction

  // check (row, slot) on plaquette (row, col), or -1 where there is none
  function automatic int check_on_plaquette(int row, int col);
    int twice_slot;
    twice_slot = col - 1 - (row % 2);
    if (row < 0 || row > 13 || twice_slot < 0 || twice_slot % 2 != 0 || twice_slot / 2 > 5) begin
      return -1;
    end
    return CheckSlots * row + twice_slot / 2;
  endfunction

  // data-qubit table
  function automatic void qubit_checks(int r, int c, output int first, output int second);
    first  = -1;
    second = -1;
    if ((r + c) % 2 == 1) begin
      if (c >= 1) first = check_on_plaquette(r, c);
      if (c <= 11) second = check_on_plaquette(r + 1, c + 1);
    end else begin
      if (c <= 11) first = check_on_plaquette(r, c + 1);
      if (c >= 1) second = check_on_plaquette(r + 1, c);
    end
  endfunction

  // hook-partner table
  function automatic int hook_partner_check(int i, int s);
    if (i == 13) return CheckSlots * 12 + s;
    if (i % 2 == 1) return CheckSlots * (i + 1) + s;
    if (s >= 1) return CheckSlots * (i + 1) + s - 1;
    return -1;
  endfunction

  function automatic int hook_qubit_number(int i, int s);
    int col;
    col = 2 * s + 1 + (i % 2) - 1;
    return QubitCols * ((i == 13) ? 12 : i) + col;
  endfunction

  function automatic int unsigned reference_address(edge_ref_t e);
    int unsigned base;
    base = EdgesPerRound * int'(e.round);
    unique case (e.kind)
      EDGE_SPACE: return base + QubitCols * int'(e.row) + int'(e.col);
      EDGE_TIME: return base + 169 + CheckSlots * int'(e.row) + int'(e.col);
      default: return base + 253 + CheckSlots * int'(e.row) + int'(e.col);
    endcase
  endfunction

  function automatic void build_lattice(bit top_open, int unsigned rounds);
    int first;
    int second;
    int partner;
    int unsigned address;
    int unsigned counts[5];
    lattice_edge_t e;

    window_top_open = top_open;
    window_rounds   = rounds;
    for (int unsigned v = 0; v < Vertices; v++) begin
      incident[v].delete();
    end

    for (int unsigned t = 0; t < WindowRounds; t++) begin
      counts = '{default: 0};
      for (int unsigned k = 0; k < EdgesPerRound; k++) begin
        address  = EdgesPerRound * t + k;
        e.exists = t < rounds;
        e.upper  = NoVertex;
        if (k < 169) begin
          e.edge_ref = '{
              round: round_t'(t),
              kind: EDGE_SPACE,
              row: 4'(k / 13),
              col: 4'(k % 13)
          };
          e.qubit = int'(k);
          qubit_checks(k / 13, k % 13, first, second);
          if (first >= 0 && second >= 0) begin
            e.lower = Checks * t + first;
            e.upper = Checks * t + second;
            e.edge_class = ((k / 13 + k % 13) % 2 == 1) ? 0 : 1;
            counts[0]++;
          end else begin
            e.lower = Checks * t + ((first >= 0) ? first : second);
            e.edge_class = (k % 13 == 0) ? 2 : 3;
            counts[1]++;
            if (first < 0 && second < 0) fail($sformatf("qubit %0d has no check", k));
          end
        end else if (k < 253) begin
          e.edge_ref = '{
              round: round_t'(t),
              kind: EDGE_TIME,
              row: 4'((k - 169) / 6),
              col: 4'((k - 169) % 6)
          };
          e.qubit = -1;
          e.lower = Checks * t + (k - 169);
          e.upper = Checks * (t + 1) + (k - 169);
          e.edge_class = 4;
          counts[2]++;
        end else begin
          e.edge_ref = '{
              round: round_t'(t),
              kind: EDGE_DIAG,
              row: 4'((k - 253) / 6),
              col: 4'((k - 253) % 6)
          };
          partner = hook_partner_check((k - 253) / 6, (k - 253) % 6);
          e.qubit = hook_qubit_number((k - 253) / 6, (k - 253) % 6);
          e.lower = Checks * t + (k - 253);
          if (partner >= 0) begin
            e.upper = Checks * (t + 1) + partner;
            e.edge_class = 5;
            counts[3]++;
          end else begin
            e.edge_class = 6;
            counts[4]++;
          end
        end

        // the top of the window
        if (k >= 169 && t + 1 == rounds) begin
          if (top_open) begin
            e.upper = NoVertex;
          end else begin
            e.exists = 1'b0;
          end
        end
        lattice[address] = e;
      end
      if (counts[0] != 143 || counts[1] != 26 || counts[2] != 84 || counts[3] != 77 ||
          counts[4] != 7) begin
        fail($sformatf("round %0d edge counts %p", t, counts));
      end
    end

    for (int unsigned a = 0; a < Edges; a++) begin
      if (lattice[a].exists) begin
        incident[lattice[a].lower].push_back(a);
        if (lattice[a].upper != NoVertex) begin
          incident[lattice[a].upper].push_back(a);
        end
      end
    end
    for (int unsigned v = 0; v < Vertices; v++) begin
      if (incident[v].size() > IncidentSlots) begin
        fail($sformatf("vertex %0d has %0d edges", v, incident[v].size()));
      end
    end
  endfunction

  // package lattice functions against the enumeration
  function automatic void check_package(bit top_open, int unsigned rounds);
    round_t last_round;
    coord_t lower;
    coord_t upper;
    logic boundary;
    int unsigned got_lower;
    int unsigned got_upper;
    lattice_edge_t e;
    bit ok;

    last_round = round_t'(rounds - 1);
    for (int unsigned a = 0; a < Edges; a++) begin
      e = lattice[a];
      expect_true(edge_addr(e.edge_ref) == edge_addr_t'(a), $sformatf(
                  "edge_addr of edge %0d (%p) gives %0d", a, e.edge_ref, edge_addr(e.edge_ref)));
      expect_true(
          edge_class(e.edge_ref) == edge_class_t'(e.edge_class), $sformatf(
          "edge_class of edge %0d: expected %0d, seen %0d", a, e.edge_class, edge_class(e.edge_ref)
          ));
      expect_true(edge_has_qubit(e.edge_ref) == (e.qubit >= 0), $sformatf(
                  "edge_has_qubit of edge %0d", a));
      if (e.qubit >= 0) begin
        expect_true(
            int'(edge_qubit(e.edge_ref)) == e.qubit, $sformatf(
            "edge_qubit of edge %0d: expected %0d, seen %0d", a, e.qubit, edge_qubit(e.edge_ref)));
      end
      expect_true(
          edge_exists(e.edge_ref, last_round, top_open) == e.exists, $sformatf(
          "edge_exists of edge %0d (top %0d, K %0d): expected %0d", a, top_open, rounds, e.exists));
      if (e.exists) begin
        lower = edge_lower(e.edge_ref);
        upper = edge_upper(e.edge_ref, last_round, top_open, boundary);
        got_lower = to_vertex(lower);
        got_upper = boundary ? NoVertex : to_vertex(upper);
        // spacelike edges between two checks have no preferred lower end
        if (e.edge_ref.kind == EDGE_SPACE && e.upper != NoVertex) begin
          ok = (got_lower == e.lower && got_upper == e.upper) ||
              (got_lower == e.upper && got_upper == e.lower);
        end else begin
          ok = got_lower == e.lower && got_upper == e.upper;
        end
        expect_true(ok, $sformatf(
                    "edge_lower/edge_upper of edge %0d (top %0d, K %0d): expected %0d-%0d, seen %0d-%0d",
                    a,
                    top_open,
                    rounds,
                    e.lower,
                    e.upper,
                    got_lower,
                    got_upper
                    ));
      end
    end
  endfunction

  // model of one expand
  function automatic edge_state_t expand_state(edge_state_t state, int unsigned edge_class);
    edge_state_t next;
    next = state;
    if (!state.stored) begin
      next.stored = 1'b1;
      next.remaining = model_weights[edge_class*WeightWidth+:WeightWidth];
    end
    next.frozen = 1'b0;
    return next;
  endfunction

  function automatic void check_vertex_response(int unsigned port, vtx_request_t request, tag_t tag,
                                                incident_t edges[IncidentSlots]);
    int unsigned count;
    int unsigned address;
    int unsigned other;
    int unsigned last_address;
    lattice_edge_t e;
    edge_state_t expected_state;
    string where;

    vertex_responses++;
    where =
        $sformatf("vertex %0d (top %0d, K %0d)", request.vertex, window_top_open, window_rounds);
    expect_true(tag == request.tag, $sformatf("%s: tag %0d, expected %0d", where, tag, request.tag
                ));
    count = 0;
    last_address = 0;
    for (int unsigned k = 0; k < IncidentSlots; k++) begin
      if (edges[k].valid) begin
        if (count >= incident[request.vertex].size()) begin
          fail($sformatf("%s: slot %0d holds an extra edge %p", where, k, edges[k].edge_ref));
          continue;
        end
        address = incident[request.vertex][count];
        e = lattice[address];
        expect_true(edges[k].edge_ref == e.edge_ref, $sformatf(
                    "%s: edge %0d is %p, expected %p (address %0d)",
                    where,
                    count,
                    edges[k].edge_ref,
                    e.edge_ref,
                    address
                    ));
        expect_true(count == 0 || address > last_address, $sformatf(
                    "%s: edge %0d out of order", where, count));
        expect_true(edges[k].edge_class == edge_class_t'(e.edge_class), $sformatf(
                    "%s: edge %0d class %0d, expected %0d",
                    where,
                    address,
                    edges[k].edge_class,
                    e.edge_class
                    ));
        other = (e.lower == request.vertex) ? e.upper : e.lower;
        if (other == NoVertex) begin
          expect_true(edges[k].other_boundary && to_vertex(edges[k].other) == BoundaryVertex,
                      $sformatf("%s: edge %0d should lead to the boundary", where, address));
        end else begin
          expect_true(!edges[k].other_boundary && to_vertex(edges[k].other) == other, $sformatf(
                      "%s: edge %0d other end %0d (boundary %0d), expected %0d",
                      where,
                      address,
                      to_vertex(
                          edges[k].other
                      ),
                      edges[k].other_boundary,
                      other
                      ));
        end
        // an expand shows a fresh edge with the weight it was stored with
        expected_state = model[address];
        if (request.expand && !expected_state.stored) begin
          expected_state.remaining = model_weights[e.edge_class*WeightWidth+:WeightWidth];
        end
        expect_true(
            edges[k].state == expected_state, $sformatf(
            "%s: edge %0d state %p, expected %p", where, address, edges[k].state, expected_state));
        if (request.expand) begin
          if (!model[address].stored) begin
            fresh_seen[address]++;
            fresh_total++;
            expect_true(fresh_seen[address] == 1, $sformatf("edge %0d seen fresh twice", address));
          end
          model[address] = expand_state(model[address], e.edge_class);
        end
        last_address = address;
        count++;
      end
    end
    expect_true(count == incident[request.vertex].size(), $sformatf(
                "%s: %0d edges, expected %0d", where, count, incident[request.vertex].size()));
  endfunction

  function automatic void check_edge_response(int unsigned port, edge_request_t request, tag_t tag,
                                              edge_state_t rdata);
    int unsigned address;

    edge_responses++;
    address = reference_address(request.edge_ref);
    expect_true(tag == request.tag, $sformatf(
                "edge port %0d: tag %0d, expected %0d", port, tag, request.tag));
    expect_true(rdata == model[address], $sformatf(
                "edge port %0d: edge %0d op %s read %p, expected %p",
                port,
                address,
                request.op.name(),
                rdata,
                model[address]
                ));
    if (request.op == EDGE_WRITE) begin
      model[address] = request.wdata;
      if (!request.wdata.stored) begin
        fresh_seen[address] = 0;
      end
    end else if (request.op == EDGE_UNFREEZE) begin
      model[address].frozen = 1'b0;
    end
  endfunction

  function automatic void reset_model();
    for (int unsigned a = 0; a < Edges; a++) begin
      model[a] = '0;
      fresh_seen[a] = 0;
    end
  endfunction

  // Monitor: the bench drives on the falling edge, so everything is settled and sampled here,
  // responses in order against the model first, then the requests taken this cycle.
  always @(negedge clk) begin
    incident_t edges[IncidentSlots];

    #2;
    if (rst_n) begin
      if (csr.active_weights != model_weights) begin
        fail($sformatf("active weights %h, expected %h", csr.active_weights, model_weights));
      end

      if (grow_vtx.rsp_valid) begin
        edges = grow_vtx.rsp_edges;
        if (vtx_pending[0].size() == 0) fail("grow vertex response without request");
        else check_vertex_response(0, vtx_pending[0].pop_front(), grow_vtx.rsp_tag, edges);
      end
      if (peel_vtx.rsp_valid) begin
        edges = peel_vtx.rsp_edges;
        if (vtx_pending[1].size() == 0) fail("peel vertex response without request");
        else check_vertex_response(1, vtx_pending[1].pop_front(), peel_vtx.rsp_tag, edges);
      end
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (grow_edge.rsp_valid[l]) begin
          if (edge_pending[l].size() == 0) fail("grow edge response without request");
          else
            check_edge_response(l, edge_pending[l].pop_front(), grow_edge.rsp_tag[l],
                                grow_edge.rsp_rdata[l]);
        end
      end

      if (grow_vtx.req_valid && grow_vtx.req_ready) begin
        vtx_pending[0].push_back('{to_vertex(grow_vtx.req_vertex), grow_vtx.req_expand,
                                 grow_vtx.req_tag});
      end
      if (peel_vtx.req_valid && peel_vtx.req_ready) begin
        vtx_pending[1].push_back('{to_vertex(peel_vtx.req_vertex), peel_vtx.req_expand,
                                 peel_vtx.req_tag});
      end
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (grow_edge.req_valid[l] && grow_edge.req_ready[l]) begin
          edge_pending[l].push_back('{grow_edge.req_op[l], grow_edge.req_edge[l],
                                    grow_edge.req_wdata[l], grow_edge.req_tag[l]});
        end
      end

      // abort and clear drop the requests in flight
      if (ctrl.abort || ctrl.clear) begin
        for (int unsigned p = 0; p < 2; p++) vtx_pending[p].delete();
        for (int unsigned p = 0; p < Lanes; p++) edge_pending[p].delete();
      end
      if (ctrl.clear) begin
        reset_model();
      end
      if (csr.apply && csr.weights_pending) begin
        model_weights = csr.shadow_weights;
      end
    end
  end

  // drivers; called on a falling edge, they return on the falling edge after the transfer
  localparam int unsigned SourceGrowVertex = 0;
  localparam int unsigned SourcePeelVertex = 1;
  localparam int unsigned SourceLane = 2;

  function automatic logic ready_of(int unsigned source);
    if (source == SourceGrowVertex) return grow_vtx.req_ready;
    if (source == SourcePeelVertex) return peel_vtx.req_ready;
    return grow_edge.req_ready[source-SourceLane];
  endfunction

  task automatic wait_taken(int unsigned source);
    #1;
    while (ready_of(
        source
    ) !== 1'b1 && !stop_traffic) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  task automatic drive_vertex(bit peel, int unsigned vertex, bit expand, tag_t tag);
    if (peel) begin
      peel_vtx.req_valid = 1'b1;
      peel_vtx.req_vertex = to_coord(vertex);
      peel_vtx.req_expand = expand;
      peel_vtx.req_tag = tag;
      wait_taken(SourcePeelVertex);
      peel_vtx.req_valid = 1'b0;
    end else begin
      grow_vtx.req_valid = 1'b1;
      grow_vtx.req_vertex = to_coord(vertex);
      grow_vtx.req_expand = expand;
      grow_vtx.req_tag = tag;
      wait_taken(SourceGrowVertex);
      grow_vtx.req_valid = 1'b0;
    end
  endtask

  task automatic drive_edge(int unsigned port, edge_op_e op, edge_ref_t edge_ref,
                            edge_state_t wdata, tag_t tag);
    grow_edge.req_valid[port] = 1'b1;
    grow_edge.req_op[port] = op;
    grow_edge.req_edge[port] = edge_ref;
    grow_edge.req_wdata[port] = wdata;
    grow_edge.req_tag[port] = tag;
    wait_taken(SourceLane + port);
    grow_edge.req_valid[port] = 1'b0;
  endtask

  function automatic int unsigned pending_count();
    int unsigned count;
    count = vtx_pending[0].size() + vtx_pending[1].size();
    for (int unsigned p = 0; p < Lanes; p++) count += edge_pending[p].size();
    return count;
  endfunction

  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while ((!ctrl.graph_idle || pending_count() != 0) && waited < 1000);
    repeat (2) @(negedge clk);
    expect_true(ctrl.graph_idle, "graph_idle not reached");
  endtask

  task automatic pulse_clear(phase_e after);
    ctrl.phase = PHASE_CLEAR;
    ctrl.clear = 1'b1;
    @(negedge clk);
    ctrl.clear = 1'b0;
    ctrl.phase = after;
  endtask

  task automatic set_window(bit top_open, int unsigned rounds, phase_e phase);
    build_lattice(top_open, rounds);
    ctrl.top_open = top_open;
    ctrl.last_round = round_t'(rounds - 1);
    ctrl.phase = phase;
    @(negedge clk);
  endtask

  function automatic edge_state_t random_state();
    edge_state_t state;
    state.stored = $urandom_range(99) < 50;
    state.frozen = $urandom_range(99) < 40;
    state.grown = $urandom_range(1);
    state.forest = $urandom_range(1);
    state.remaining = weight_t'($urandom);
    return state;
  endfunction

  function automatic edge_op_e random_op();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 35) return EDGE_READ;
    if (pick < 65) return EDGE_WRITE;
    return EDGE_UNFREEZE;
  endfunction

  // every vertex of the window once, back to back
  task automatic sweep(bit peel, bit top_open, int unsigned rounds);
    int unsigned first_cycle;
    int unsigned count;

    set_window(top_open, rounds, peel ? PHASE_PEEL : PHASE_GROW);
    check_package(top_open, rounds);
    count = Checks * rounds;
    first_cycle = cycle;
    for (int unsigned v = 0; v < count; v++) begin
      drive_vertex(peel, v, 1'b0, tag_t'(v));
    end
    wait_idle();
    $display("tb_graph: sweep top %0d K %0d: %0d queries in %0d cycles", top_open, rounds, count,
             cycle - first_cycle);
  endtask

  // shared region of a few rounds, so that requesters meet on the same edges
  task automatic build_region();
    int unsigned address;
    bit [Edges-1:0] taken;

    region_vertices.delete();
    region_edges.delete();
    taken = '0;
    for (int unsigned t = 4; t <= 6; t++) begin
      for (int unsigned c = 18; c < 60; c++) begin
        region_vertices.push_back(Checks * t + c);
        for (int unsigned n = 0; n < incident[Checks*t+c].size(); n++) begin
          address = incident[Checks*t+c][n];
          if (!taken[address]) begin
            taken[address] = 1'b1;
            region_edges.push_back(address);
          end
        end
      end
    end
  endtask

  task automatic vertex_requester(int unsigned id, int unsigned queries, bit peel);
    for (int unsigned n = 0; n < queries && !stop_traffic; n++) begin
      vertex_port_lock.get(1);
      if (!stop_traffic) begin
        drive_vertex(peel, region_vertices[$urandom_range(region_vertices.size()-1)],
                     $urandom_range(99) < 75, tag_t'({id[1:0], n[3:0]}));
      end
      vertex_port_lock.put(1);
      if ($urandom_range(3) == 0) @(negedge clk);
    end
  endtask

  task automatic edge_requester(int unsigned port, int unsigned ops);
    int unsigned address;
    for (int unsigned n = 0; n < ops && !stop_traffic; n++) begin
      address = region_edges[$urandom_range(region_edges.size()-1)];
      drive_edge(port, random_op(), lattice[address].edge_ref, random_state(), tag_t'(n));
      if ($urandom_range(2) == 0) @(negedge clk);
    end
  endtask

  task automatic random_traffic(int unsigned queries, int unsigned edge_ops);
    fork
      vertex_requester(0, queries / 4, 1'b0);
      vertex_requester(1, queries / 4, 1'b0);
      vertex_requester(2, queries / 4, 1'b0);
      vertex_requester(3, queries / 4, 1'b0);
      edge_requester(0, edge_ops);
      edge_requester(1, edge_ops);
      edge_requester(2, edge_ops);
      edge_requester(3, edge_ops);
    join
  endtask

  // every region edge read back through the lanes
  task automatic read_back_region();
    int unsigned index;
    index = 0;
    while (index < region_edges.size()) begin
      fork
        begin
          if (index + 0 < region_edges.size())
            drive_edge(0, EDGE_READ, lattice[region_edges[index+0]].edge_ref, '0, '0);
        end
        begin
          if (index + 1 < region_edges.size())
            drive_edge(1, EDGE_READ, lattice[region_edges[index+1]].edge_ref, '0, '0);
        end
        begin
          if (index + 2 < region_edges.size())
            drive_edge(2, EDGE_READ, lattice[region_edges[index+2]].edge_ref, '0, '0);
        end
        begin
          if (index + 3 < region_edges.size())
            drive_edge(3, EDGE_READ, lattice[region_edges[index+3]].edge_ref, '0, '0);
        end
      join
      index += Lanes;
    end
    wait_idle();
  endtask

  // expands on distinct vertices back to back
  task automatic expand_rate(output int unsigned cycles, output int unsigned queries);
    int unsigned first_cycle;
    first_cycle = cycle;
    queries = 0;
    for (int unsigned v = Checks * 10; v < Checks * 13; v++) begin
      drive_vertex(1'b0, v, 1'b1, tag_t'(v));
      queries++;
    end
    wait_idle();
    cycles = cycle - first_cycle;
  endtask

  task automatic abort_run(int unsigned run);
    int unsigned idle_wait;
    int unsigned writes_after;

    stop_traffic = 1'b0;
    fork
      random_traffic(200, 100);
      begin
        repeat (20 + $urandom_range(60)) @(negedge clk);
        ctrl.abort   = 1'b1;
        stop_traffic = 1'b1;
        @(negedge clk);
        ctrl.abort = 1'b0;
      end
    join
    grow_vtx.req_valid = 1'b0;
    grow_edge.req_valid = '0;

    idle_wait = 0;
    writes_after = 0;
    while (!ctrl.graph_idle && idle_wait < 100) begin
      @(negedge clk);
      idle_wait++;
    end
    expect_true(idle_wait <= AbortIdleLimit, $sformatf(
                "abort %0d: idle after %0d cycles", run, idle_wait));
    if (idle_wait > abort_idle_max) abort_idle_max = idle_wait;
    repeat (1 + run % 3) begin
      @(negedge clk);
      if (u_dut.write_busy != '0) writes_after++;
    end
    pulse_clear(PHASE_GROW);
    repeat (4) begin
      @(negedge clk);
      if (u_dut.write_busy != '0) writes_after++;
    end
    expect_true(writes_after == 0, $sformatf(
                "abort %0d: %0d writes after the abort", run, writes_after));
    stop_traffic = 1'b0;
    read_back_region();
  endtask

  initial begin
    int unsigned rate_cycles;
    int unsigned rate_queries;

    rst_n = 1'b0;
    ctrl.phase = PHASE_IDLE;
    ctrl.open = 1'b0;
    ctrl.grow_start = 1'b0;
    ctrl.peel_start = 1'b0;
    ctrl.abort = 1'b0;
    ctrl.clear = 1'b0;
    ctrl.commit_req = 1'b0;
    ctrl.top_open = 1'b1;
    ctrl.last_round = 5'd25;
    csr.shadow_weights = '0;
    csr.weights_pending = 1'b0;
    csr.apply = 1'b0;
    grow_vtx.req_valid = 1'b0;
    peel_vtx.req_valid = 1'b0;
    grow_edge.req_valid = '0;
    model_weights = WeightsReset;
    reset_model();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // lattice and incident edges
    sweep(1'b0, 1'b1, WindowRounds);
    sweep(1'b1, 1'b0, 1);
    sweep(1'b0, 1'b0, 2);
    sweep(1'b1, 1'b0, 13);
    sweep(1'b0, 1'b0, 14);
    sweep(1'b1, 1'b0, 25);
    sweep(1'b0, 1'b0, WindowRounds);

    // weight table
    ctrl.phase = PHASE_IDLE;
    csr.shadow_weights = SecondWeights;
    csr.apply = 1'b1;
    @(negedge clk);
    csr.apply = 1'b0;
    repeat (2) @(negedge clk);
    expect_true(csr.active_weights == WeightsReset, "weights loaded without weights_pending");
    csr.shadow_weights  = RandomWeights;
    csr.weights_pending = 1'b1;
    @(negedge clk);
    csr.apply = 1'b1;
    @(negedge clk);
    csr.apply = 1'b0;
    csr.weights_pending = 1'b0;
    repeat (2) @(negedge clk);
    expect_true(csr.active_weights == RandomWeights, "weights not loaded at apply");

    // expand rate on a cleared window
    set_window(1'b1, WindowRounds, PHASE_GROW);
    expand_rate(rate_cycles, rate_queries);
    $display("tb_graph: %0d expands in %0d cycles", rate_queries, rate_cycles);
    pulse_clear(PHASE_GROW);

    // four requesters and four lanes on shared edges
    build_region();
    random_traffic(RandomQueries, RandomEdgeOps);
    wait_idle();
    $display("tb_graph: random run, %0d vertex and %0d edge responses, %0d fresh hand-outs",
             vertex_responses, edge_responses, fresh_total);

    // the peel vertex port
    set_window(1'b0, 20, PHASE_PEEL);
    build_region();
    for (int unsigned n = 0; n < PeelQueries; n++) begin
      int unsigned vertex;
      vertex = region_vertices[$urandom_range(region_vertices.size()-1)];
      drive_vertex(1'b1, vertex, $urandom_range(1), tag_t'(n));
    end
    wait_idle();
    $display("tb_graph: peel run done");

    // clear takes one cycle
    pulse_clear(PHASE_GROW);
    read_back_region();
    $display("tb_graph: clear checked on %0d edges", region_edges.size());

    // abort with work in flight
    set_window(1'b1, WindowRounds, PHASE_GROW);
    build_region();
    for (int unsigned run = 0; run < AbortRuns; run++) begin
      abort_run(run);
    end
    $display("tb_graph: %0d aborts, graph_idle at most %0d cycles after the abort", AbortRuns,
             abort_idle_max);

    wait_idle();
    $display("tb_graph: %0d vertex responses, %0d edge responses", vertex_responses,
             edge_responses);
    $display("tb_graph: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_graph failed");
    end
    $finish;
  end

endmodule
