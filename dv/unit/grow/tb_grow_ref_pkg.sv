package tb_grow_ref_pkg;

  localparam int RoundChecks = 84;
  localparam int RoundEdges = 337;
  localparam int VertexCount = 26 * RoundChecks;
  localparam int EdgeCount = 26 * RoundEdges;
  localparam int Boundary = VertexCount;
  localparam int StoreLimit = 1024;

  class grow_ref;
    // lattice
    bit present[EdgeCount];
    int end_a[EdgeCount];
    int end_b[EdgeCount];
    int edge_cls[EdgeCount];
    int incident[VertexCount][$];

    // growth state
    int parent[VertexCount];
    int size[VertexCount];
    bit parity[VertexCount];
    bit touches[VertexCount];
    bit clustered[VertexCount];
    bit expanded[VertexCount];
    bit stored[EdgeCount];
    bit grown[EdgeCount];
    int remaining[EdgeCount];
    int stored_step[EdgeCount];
    int candidate_step[EdgeCount];

    int steps;
    int max_live;
    bit must_fail;

    // store bound, and its terms at the step that sets it, counted from 1
    int store_bound;
    int bound_step;
    int bound_edges;
    int bound_vertices;
    int bound_kept;

    // check (row, slot) from plaquette (row, column), or -1
    static function int plaquette_check(int row, int column);
      return 6 * row + (column - 1 - (row % 2)) / 2;
    endfunction

    // the one or two checks of data qubit (r, c)
    static function void qubit_checks(int r, int c, output int first, output int second);
      first  = -1;
      second = -1;
      if ((r + c) % 2 == 1) begin
        if (c >= 1) first = plaquette_check(r, c);
        if (c <= 11) second = plaquette_check(r + 1, c + 1);
      end else begin
        if (c <= 11) first = plaquette_check(r, c + 1);
        if (c >= 1) second = plaquette_check(r + 1, c);
      end
    endfunction

    static function int hook_partner(int check);
      int i;
      int s;
      i = check / 6;
      s = check % 6;
      if (i == 13) return 6 * 12 + s;
      if (i % 2 == 1) return 6 * (i + 1) + s;
      if (s >= 1) return 6 * (i + 1) + s - 1;
      return -1;
    endfunction

    function void build(int rounds, bit top_open);
      int first;
      int second;
      int address;
      int partner;
      int spacelike;
      int space_boundary;
      int diagonal_boundary;
      for (int v = 0; v < VertexCount; v++) begin
        incident[v].delete();
      end
      for (int t = 0; t < 26; t++) begin
        spacelike = 0;
        space_boundary = 0;
        diagonal_boundary = 0;
        for (int k = 0; k < RoundEdges; k++) begin
          address = RoundEdges * t + k;
          present[address] = 1'b0;
          if (t >= rounds) continue;
          if (k < 169) begin
            qubit_checks(k / 13, k % 13, first, second);
            present[address] = 1'b1;
            if (first >= 0 && second >= 0) begin
              end_a[address] = RoundChecks * t + first;
              end_b[address] = RoundChecks * t + second;
              edge_cls[address] = ((k / 13 + k % 13) % 2 == 1) ? 0 : 1;
              spacelike++;
            end else begin
              end_a[address] = RoundChecks * t + ((first >= 0) ? first : second);
              end_b[address] = Boundary;
              edge_cls[address] = (k % 13 == 0) ? 2 : 3;
              space_boundary++;
            end
          end else if (t < rounds - 1 || top_open) begin
            present[address] = 1'b1;
            if (k < 253) begin
              end_a[address] = RoundChecks * t + k - 169;
              end_b[address] = (t == rounds - 1) ? Boundary : RoundChecks * (t + 1) + k - 169;
              edge_cls[address] = 4;
            end else begin
              partner = hook_partner(k - 253);
              end_a[address] = RoundChecks * t + k - 253;
              end_b[address] = (partner < 0 || t == rounds - 1) ? Boundary :
                  RoundChecks * (t + 1) + partner;
              edge_cls[address] = (partner < 0) ? 6 : 5;
              if (partner < 0) diagonal_boundary++;
            end
          end
          if (present[address]) begin
            incident[end_a[address]].push_back(address);
            if (end_b[address] != Boundary) incident[end_b[address]].push_back(address);
          end
        end
        if (t < rounds && (spacelike != 143 || space_boundary != 26)) begin
          $error("reference lattice: round %0d has %0d and %0d spacelike edges", t, spacelike,
                 space_boundary);
        end
        if (t < rounds - 1 && diagonal_boundary != 7) begin
          $error("reference lattice: round %0d has %0d diagonal boundary edges", t,
                 diagonal_boundary);
        end
      end
      for (int v = 0; v < VertexCount; v++) begin
        if (incident[v].size() > 9) begin
          $error("reference lattice: vertex %0d has %0d incident edges", v, incident[v].size());
        end
      end
    endfunction

    function int root(int v);
      while (parent[v] != v) v = parent[v];
      return v;
    endfunction

    function bit active_root(int r);
      return parity[r] && !touches[r];
    endfunction

    function void unite(int u, int w);
      int ru;
      int rw;
      ru = root(u);
      rw = root(w);
      clustered[u] = 1'b1;
      clustered[w] = 1'b1;
      if (ru == rw) return;
      if (size[ru] < size[rw] || (size[ru] == size[rw] && rw < ru)) begin
        int swap;
        swap = ru;
        ru   = rw;
        rw   = swap;
      end
      parent[rw] = ru;
      size[ru] += size[rw];
      parity[ru] ^= parity[rw];
      touches[ru] |= touches[rw];
    endfunction

    function void run(int defects[$], int weights[8]);
      int candidates [$];
      bit any_active;
      int m;
      int live;
      int waiting;
      int unexpanded;
      int kept;
      for (int v = 0; v < VertexCount; v++) begin
        parent[v] = v;
        size[v] = 1;
        parity[v] = 1'b0;
        touches[v] = 1'b0;
        clustered[v] = 1'b0;
        expanded[v] = 1'b0;
      end
      for (int e = 0; e < EdgeCount; e++) begin
        stored[e] = 1'b0;
        grown[e] = 1'b0;
        remaining[e] = 0;
        stored_step[e] = -1;
        candidate_step[e] = -1;
      end
      foreach (defects[d]) begin
        clustered[defects[d]] = 1'b1;
        parity[defects[d]] = 1'b1;
      end
      steps = 0;
      max_live = 0;
      kept = 0;
      store_bound = 0;
      bound_step = -1;
      bound_edges = 0;
      bound_vertices = 0;
      bound_kept = 0;

      forever begin
        // 1. active clusters
        any_active = 1'b0;
        for (int v = 0; v < VertexCount; v++) begin
          if (clustered[v] && parent[v] == v && active_root(v)) any_active = 1'b1;
        end
        if (!any_active) break;

        unexpanded = 0;
        for (int v = 0; v < VertexCount; v++) begin
          if (clustered[v] && !expanded[v]) unexpanded++;
        end

        // 2. expansion
        // An edge stored in an earlier step that was not a candidate in the step before is kept,
        // and the expansion that finds it takes a second entry for it.
        for (int v = 0; v < VertexCount; v++) begin
          if (clustered[v] && !expanded[v] && active_root(root(v))) begin
            expanded[v] = 1'b1;
            for (int i = 0; i < incident[v].size(); i++) begin
              int e;
              e = incident[v][i];
              if (!stored[e]) begin
                stored[e] = 1'b1;
                stored_step[e] = steps;
                remaining[e] = weights[edge_cls[e]];
              end else if (!grown[e] && stored_step[e] < steps &&
                           candidate_step[e] != steps - 1) begin
                kept++;
              end
            end
          end
        end

        // 3. candidates, and the store count after step 2
        candidates.delete();
        live = 0;
        waiting = 0;
        for (int e = 0; e < EdgeCount; e++) begin
          if (!stored[e] || grown[e]) continue;
          waiting++;
          if (end_b[e] == Boundary) begin
            live++;
            if (active_root(root(end_a[e]))) candidates.push_back(e);
          end else if (root(end_a[e]) != root(end_b[e])) begin
            live++;
            if (active_root(root(end_a[e])) || active_root(root(end_b[e]))) begin
              candidates.push_back(e);
            end
          end
        end
        for (int v = 0; v < VertexCount; v++) begin
          if (clustered[v] && !expanded[v]) live++;
        end
        if (live > max_live) max_live = live;
        foreach (candidates[c]) candidate_step[candidates[c]] = steps;

        if (waiting + unexpanded + kept > store_bound) begin
          store_bound = waiting + unexpanded + kept;
          bound_step = steps + 1;
          bound_edges = waiting;
          bound_vertices = unexpanded;
          bound_kept = kept;
        end
        if (candidates.size() == 0) break;

        // 4. lowest remaining weight
        m = 16;
        foreach (candidates[c]) begin
          if (remaining[candidates[c]] < m) m = remaining[candidates[c]];
        end
        foreach (candidates[c]) remaining[candidates[c]] -= m;

        // 5. growth, in ascending edge address
        foreach (candidates[c]) begin
          int e;
          e = candidates[c];
          if (remaining[e] != 0) continue;
          grown[e] = 1'b1;
          if (end_b[e] == Boundary) begin
            touches[root(end_a[e])] = 1'b1;
          end else begin
            unite(end_a[e], end_b[e]);
          end
        end
        steps++;
      end
      must_fail = max_live > StoreLimit;
    endfunction
  endclass

endpackage
