module tb_lattice;
  import sar_pkg::*;

  import "DPI-C" function int lattice_edge(input int addr, input int rounds, input int top_open, output int cls,
                                           output int qubit, output int lower, output int upper);
  import "DPI-C" function int lattice_incident(input int vertex, input int rounds, input int top_open,
                                               input int index);

  localparam int ReportLimit = 40;

  int closed_rounds[6] = '{26, 25, 14, 13, 2, 1};
  int checks = 0;
  int mismatches = 0;
  bit slot_cols;

  function automatic void compare(bit ok, string item, string expected, string seen);
    checks++;
    if (ok) return;
    mismatches++;
    if (mismatches <= ReportLimit) $display("MISMATCH %s: expected %s, seen %s", item, expected, seen);
  endfunction

  function automatic string edge_name(int addr);
    return $sformatf("edge %0d (round %0d, k %0d)", addr, addr / EdgesPerRound, addr % EdgesPerRound);
  endfunction

  function automatic string vertex_name(int v);
    return $sformatf("vertex %0d (round %0d, row %0d, slot %0d)", v, v / Checks, (v % Checks) / 6, v % 6);
  endfunction

  function automatic coord_t coord_of(int v);
    coord_t c;
    c.round = v / Checks;
    c.row = (v % Checks) / 6;
    c.slot = v % 6;
    return c;
  endfunction

  // row and col hold the qubit of a spacelike edge and the lower check of the others
  function automatic edge_ref_t ref_of(int addr);
    edge_ref_t e;
    int k = addr % EdgesPerRound;
    int c = k < 253 ? k - 169 : k - 253;
    e.round = addr / EdgesPerRound;
    if (k < Qubits) begin
      e.kind = EDGE_SPACE;
      e.row = k / QubitCols;
      e.col = k % QubitCols;
    end else begin
      e.kind = k < 253 ? EDGE_TIME : EDGE_DIAG;
      e.row = c / 6;
      e.col = slot_cols ? c % 6 : 2 * (c % 6) + 1 + (c / 6) % 2;
    end
    return e;
  endfunction

  // the lower check is given by slot or by plaquette column; the package decides
  task automatic find_convention();
    edge_ref_t probe;
    probe.round = '0;
    probe.kind = EDGE_TIME;
    probe.row = 4'd1;
    probe.col = 4'd0;
    if (edge_addr(probe) == 14'd175) begin
      slot_cols = 1'b1;
      $display("edge_ref_t: lower check given by row and slot");
      return;
    end
    probe.col = 4'd2;
    if (edge_addr(probe) == 14'd175) begin
      slot_cols = 1'b0;
      $display("edge_ref_t: lower check given by row and plaquette column");
      return;
    end
    compare(1'b0, "edge_addr of timelike check (1, 0) in round 0", "175", "neither slot nor column encoding");
    slot_cols = 1'b1;
  endtask

  // fields that do not depend on the window shape
  task automatic check_edges();
    for (int addr = 0; addr < Edges; addr++) begin
      int cls, qubit, lower, upper;
      edge_ref_t e = ref_of(addr);
      void'(lattice_edge(addr, WindowRounds, 1, cls, qubit, lower, upper));
      compare(int'(edge_addr(e)) == addr, edge_name(addr), $sformatf("address %0d", addr),
              $sformatf("address %0d", edge_addr(e)));
      compare(int'(edge_class(e)) == cls, edge_name(addr), $sformatf("class %0d", cls),
              $sformatf("class %0d", edge_class(e)));
      compare(edge_has_qubit(e) == (qubit >= 0), edge_name(addr), $sformatf("has qubit %0d", qubit >= 0),
              $sformatf("has qubit %0d", edge_has_qubit(e)));
      if (qubit >= 0)
        compare(int'(edge_qubit(e)) == qubit, edge_name(addr), $sformatf("qubit %0d", qubit),
                $sformatf("qubit %0d", edge_qubit(e)));
      compare(int'(vertex_index(edge_lower(e))) == lower, edge_name(addr), $sformatf("lower %0d", lower),
              $sformatf("lower %0d", vertex_index(edge_lower(e))));
    end
  endtask

  task automatic check_vertices();
    for (int v = 0; v < Vertices; v++)
      compare(int'(vertex_index(coord_of(v))) == v, vertex_name(v), $sformatf("index %0d", v),
              $sformatf("index %0d", vertex_index(coord_of(v))));
  endtask

  task automatic check_shape(int rounds, bit top_open);
    round_t last = round_t'(rounds - 1);
    string shape = $sformatf("K = %0d, top %s", rounds, top_open ? "open" : "closed");

    // existence and upper endpoints of the window's edges
    for (int addr = 0; addr < Edges; addr++) begin
      int cls, qubit, lower, upper;
      logic boundary;
      coord_t up;
      edge_ref_t e = ref_of(addr);
      bit exists = lattice_edge(addr, rounds, top_open, cls, qubit, lower, upper) != 0;
      compare(edge_exists(e, last, top_open) == exists, {edge_name(addr), ", ", shape},
              $sformatf("exists %0d", exists), $sformatf("exists %0d", edge_exists(e, last, top_open)));
      if (!exists) continue;
      up = edge_upper(e, last, top_open, boundary);
      if (upper == BoundaryVertex)
        compare(boundary === 1'b1, {edge_name(addr), ", ", shape}, "upper boundary",
                $sformatf("boundary %b, upper %0d", boundary, vertex_index(up)));
      else
        compare(boundary === 1'b0 && int'(vertex_index(up)) == upper, {edge_name(addr), ", ", shape},
                $sformatf("upper %0d", upper), $sformatf("boundary %b, upper %0d", boundary, vertex_index(up)));
    end

    // incident lists, valid slots taken in slot order
    for (int v = 0; v < Checks * rounds; v++) begin
      coord_t c = coord_of(v);
      logic [IncidentSlots-1:0] valid = incident_valid(c, last, top_open);
      string want = "";
      string seen = "";
      int n = 0;
      bit same = 1'b1;
      for (int slot = 0; slot < IncidentSlots; slot++) begin
        int addr;
        if (!valid[slot]) continue;
        addr = int'(edge_addr(incident_edge(c, slot)));
        seen = {seen, $sformatf(" %0d", addr)};
        if (lattice_incident(v, rounds, top_open, n) != addr) same = 1'b0;
        n++;
      end
      if (lattice_incident(v, rounds, top_open, n) != -1) same = 1'b0;
      for (int i = 0; lattice_incident(v, rounds, top_open, i) >= 0; i++)
        want = {want, $sformatf(" %0d", lattice_incident(v, rounds, top_open, i))};
      compare(same, {vertex_name(v), ", ", shape}, {"incident", want}, {"incident", seen});
    end
  endtask

  initial begin
    find_convention();
    check_edges();
    check_vertices();
    check_shape(26, 1'b1);
    foreach (closed_rounds[i]) check_shape(closed_rounds[i], 1'b0);
    $display("lattice: %0d checks, %0d mismatches", checks, mismatches);
    if (mismatches != 0) $error("lattice: the package disagrees with the specification's lattice");
    $finish;
  end
endmodule
