module sar_grow_chk
  import sar_pkg::*;
  import sar_grow_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   drop,
    input logic   halted,
    input phase_e phase,
    input logic   grow_start,
    input logic   abort,
    input logic   clear,
    input logic   seed_idle,
    input logic   grow_done,
    input logic   grow_idle,
    input logic   fail_edge,

    input logic   defect_valid,
    input logic   defect_ready,
    input coord_t defect_vertex,

    input logic   query_valid,
    input logic   query_ready,
    input coord_t query_vertex,
    input logic   query_expand,
    input tag_t   query_tag,
    input logic   query_rsp_valid,

    input logic    [Lanes-1:0] uf_req_valid,
    input logic    [Lanes-1:0] uf_req_ready,
    input uf_op_e              uf_req_op   [Lanes],
    input vertex_t             uf_req_a    [Lanes],
    input vertex_t             uf_req_b    [Lanes],
    input tag_t                uf_req_tag  [Lanes],
    input logic    [Lanes-1:0] uf_rsp_valid,
    input tag_t                uf_rsp_tag  [Lanes],
    input uf_rsp_t             uf_rsp      [Lanes],

    input logic        [Lanes-1:0] edge_req_valid,
    input logic        [Lanes-1:0] edge_req_ready,
    input edge_op_e                edge_req_op   [Lanes],
    input edge_ref_t               edge_req_edge [Lanes],
    input edge_state_t             edge_req_wdata[Lanes],
    input tag_t                    edge_req_tag  [Lanes],
    input logic        [Lanes-1:0] edge_rsp_valid,
    input tag_t                    edge_rsp_tag  [Lanes],

    input logic step_start,
    input logic step_search,
    input logic step_unite,
    input logic [Lanes-1:0][EntryCountWidth-1:0] lane_bump,
    input logic [Lanes-1:0][EntryCountWidth-1:0] lane_stack,
    input logic [CountWidth-1:0] active_count,
    input logic [Lanes-1:0] alloc_fail,
    input logic [Lanes-1:0] lane_room,
    input logic store_full
);

  int unsigned failures = 0;

  localparam int unsigned Tags = 1 << TagWidth;
  localparam int unsigned QueryRoom = 4;

  int unsigned uf_open[Lanes][Tags];
  int unsigned edge_open[Lanes][Tags];
  int unsigned queries_open;
  vertex_t find_vertex[Lanes][Tags];

  // activity of each vertex's cluster as the finds of the current step saw it
  int unsigned step;
  int unsigned seen_step[Vertices];
  bit seen_active[Vertices];

  int unsigned used_total;
  logic [Lanes-1:0] uf_fire;
  logic [Lanes-1:0] edge_fire;
  logic [Lanes-1:0] unite_ok;

  always_comb begin
    used_total = 0;
    for (int i = 0; i < Lanes; i++) begin
      used_total += int'(lane_bump[i]) - int'(lane_stack[i]);
      uf_fire[i]   = uf_req_valid[i] && uf_req_ready[i];
      edge_fire[i] = edge_req_valid[i] && edge_req_ready[i];
    end
  end

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      unite_ok[i] = 1'b0;
      if (uf_req_a[i] < vertex_t'(Vertices)) begin
        unite_ok[i] = seen_step[uf_req_a[i]] == step && seen_active[uf_req_a[i]];
      end
      if (uf_req_b[i] < vertex_t'(Vertices)) begin
        unite_ok[i] = unite_ok[i] || (seen_step[uf_req_b[i]] == step && seen_active[uf_req_b[i]]);
      end
    end
  end

  // outstanding requests by tag
  always @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      queries_open <= 0;
      for (int i = 0; i < Lanes; i++) begin
        for (int t = 0; t < Tags; t++) begin
          uf_open[i][t]   <= 0;
          edge_open[i][t] <= 0;
        end
      end
    end else begin
      queries_open <= queries_open + int'(query_valid && query_ready) - int'(query_rsp_valid);
      for (int i = 0; i < Lanes; i++) begin
        if (uf_fire[i] && !(uf_rsp_valid[i] && uf_rsp_tag[i] == uf_req_tag[i])) begin
          uf_open[i][uf_req_tag[i]] <= uf_open[i][uf_req_tag[i]] + 1;
        end
        if (uf_rsp_valid[i] && !(uf_fire[i] && uf_rsp_tag[i] == uf_req_tag[i])) begin
          uf_open[i][uf_rsp_tag[i]] <= uf_open[i][uf_rsp_tag[i]] - 1;
        end
        if (edge_fire[i] && !(edge_rsp_valid[i] && edge_rsp_tag[i] == edge_req_tag[i])) begin
          edge_open[i][edge_req_tag[i]] <= edge_open[i][edge_req_tag[i]] + 1;
        end
        if (edge_rsp_valid[i] && !(edge_fire[i] && edge_rsp_tag[i] == edge_req_tag[i])) begin
          edge_open[i][edge_rsp_tag[i]] <= edge_open[i][edge_rsp_tag[i]] - 1;
        end
      end
    end
  end

  // finds of a step record what they saw
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      step <= 1;
    end else if (step_start) begin
      step <= step + 1;
    end
    for (int i = 0; i < Lanes; i++) begin
      if (uf_fire[i] && uf_req_op[i] == UF_FIND) begin
        find_vertex[i][uf_req_tag[i]] <= uf_req_a[i];
      end
      if (rst_n && !drop && step_search && uf_rsp_valid[i] && !uf_rsp_tag[i][TagOwnBit]) begin
        seen_step[find_vertex[i][uf_rsp_tag[i]]]   <= step;
        seen_active[find_vertex[i][uf_rsp_tag[i]]] <= cluster_active(uf_rsp[i].root_rec_a);
      end
    end
  end

  // control pulses and idle
  a_grow_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) grow_done |=> !grow_done)
  else begin
    failures++;
    $error("grow_done longer than one cycle");
  end

  a_grow_done_phase :
  assert property (@(posedge clk) disable iff (!rst_n) grow_done |-> phase == PHASE_GROW)
  else begin
    failures++;
    $error("grow_done outside the grow phase");
  end

  a_fail_edge_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fail_edge |=> !fail_edge)
  else begin
    failures++;
    $error("fail_edge longer than one cycle");
  end

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) abort |-> ##[0:16] grow_idle)
  else begin
    failures++;
    $error("grow_idle not within 16 cycles of abort");
  end

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seed_idle, grow_done, grow_idle, fail_edge, defect_ready, query_valid}
  ))
  else begin
    failures++;
    $error("unknown control output");
  end

  a_grow_start_phase :
  assert property (@(posedge clk) disable iff (!rst_n) grow_start |-> phase == PHASE_GROW)
  else begin
    failures++;
    $error("grow_start outside the grow phase");
  end

  // defect stream
  a_defect_ready_phase :
  assert property (@(posedge clk) disable iff (!rst_n) defect_ready |-> phase == PHASE_SEED)
  else begin
    failures++;
    $error("defect ready outside the seed phase");
  end

  a_defect_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort || clear)
      defect_valid && !defect_ready |=> defect_valid && $stable(
      defect_vertex
  ))
  else begin
    failures++;
    $error("defect withdrawn or changed before it was taken");
  end

  // incident-edge queries
  a_query_known :
  assert property (@(posedge clk) disable iff (!rst_n) query_valid |-> !$isunknown(
      {query_vertex, query_expand, query_tag}
  ) && query_expand)
  else begin
    failures++;
    $error("query with unknown fields or without expand");
  end

  a_query_held :
  assert property (@(posedge clk) disable iff (!rst_n || drop || clear)
      query_valid && !query_ready |=> query_valid && $stable(
      {query_vertex, query_tag}
  ))
  else begin
    failures++;
    $error("query withdrawn or changed before it was taken");
  end

  a_query_room :
  assert property (@(posedge clk) disable iff (!rst_n || drop || clear) queries_open <= QueryRoom)
  else begin
    failures++;
    $error("more queries in flight than response entries");
  end

  a_query_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || drop || clear)
      query_rsp_valid |-> queries_open != 0)
  else begin
    failures++;
    $error("query response without a query");
  end

  // store occupancy
  a_store_limit :
  assert property (@(posedge clk) disable iff (!rst_n) used_total <= StoreDepth)
  else begin
    failures++;
    $error("store holds %0d entries", used_total);
  end

  a_overflow_reported :
  assert property (@(posedge clk) disable iff (!rst_n || clear || abort)
      alloc_fail != '0 && !halted |-> ##[1:2] fail_edge)
  else begin
    failures++;
    $error("no free entry, and fail_edge was not raised");
  end

  // an edge finds no entry only once every lane has claimed all of its own
  a_store_full_reported :
  assert property (@(posedge clk) disable iff (!rst_n || clear || abort)
      store_full && !halted |=> fail_edge)
  else begin
    failures++;
    $error("the store is full, and fail_edge was not raised");
  end

  a_store_full_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || clear || abort) store_full |-> $past(
      lane_room == '0
  ))
  else begin
    failures++;
    $error("store full reported while a lane had room");
  end

  a_count_positive :
  assert property (@(posedge clk) disable iff (!rst_n) !active_count[CountWidth-1])
  else begin
    failures++;
    $error("active-cluster count below zero");
  end

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    logic [$bits(uf_op_e)+2*VertexWidth+TagWidth-1:0] uf_request;
    logic [$bits(uf_op_e)+2*VertexWidth+TagWidth-1:0] uf_request_q;
    logic [$bits(edge_op_e)+$bits(edge_ref_t)+$bits(edge_state_t)+TagWidth-1:0] edge_request;
    logic [$bits(edge_op_e)+$bits(edge_ref_t)+$bits(edge_state_t)+TagWidth-1:0] edge_request_q;

    assign uf_request   = {uf_req_op[i], uf_req_a[i], uf_req_b[i], uf_req_tag[i]};
    assign edge_request = {edge_req_op[i], edge_req_edge[i], edge_req_wdata[i], edge_req_tag[i]};

    // Past values are kept in registers of the checker, because Verilator takes $stable of a
    // signal declared in a generate loop from another iteration.
    always_ff @(posedge clk) begin
      uf_request_q   <= uf_request;
      edge_request_q <= edge_request;
    end

    a_uf_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        uf_req_valid[i]
    ) && (!uf_req_valid[i] || !$isunknown(
        {uf_req_op[i], uf_req_a[i], uf_req_b[i], uf_req_tag[i]}
    )))
    else begin
      failures++;
      $error("lane %0d: unknown root-table request", i);
    end

    a_uf_held :
    assert property (@(posedge clk) disable iff (!rst_n || drop || clear)
        uf_req_valid[i] && !uf_req_ready[i] |=> uf_req_valid[i] && uf_request === uf_request_q)
    else begin
      failures++;
      $error("lane %0d: root-table request withdrawn or changed before it was taken", i);
    end

    a_uf_operand :
    assert property (@(posedge clk) disable iff (!rst_n)
        uf_req_valid[i] |-> uf_req_a[i] < vertex_t'(Vertices) &&
        (uf_req_op[i] != UF_UNITE || uf_req_b[i] <= vertex_t'(BoundaryVertex)))
    else begin
      failures++;
      $error("lane %0d: operand outside the lattice", i);
    end

    a_uf_seed_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        uf_req_valid[i] && uf_req_op[i] == UF_SEED |-> phase == PHASE_SEED)
    else begin
      failures++;
      $error("lane %0d: seed outside the seed phase", i);
    end

    a_uf_grow_ops :
    assert property (@(posedge clk) disable iff (!rst_n)
        uf_req_valid[i] && uf_req_op[i] != UF_SEED |-> phase == PHASE_GROW &&
        (uf_req_op[i] == UF_FIND || uf_req_op[i] == UF_UNITE))
    else begin
      failures++;
      $error("lane %0d: root-table operation %s out of place", i, uf_req_op[i].name());
    end

    a_uf_tag_free :
    assert property (@(posedge clk) disable iff (!rst_n || drop || clear)
        uf_fire[i] |-> uf_open[i][uf_req_tag[i]] == 0)
    else begin
      failures++;
      $error("lane %0d: root-table tag %0d reused while open", i, uf_req_tag[i]);
    end

    a_uf_response_expected :
    assert property (@(posedge clk) disable iff (!rst_n || drop || clear)
        uf_rsp_valid[i] |-> uf_open[i][uf_rsp_tag[i]] != 0)
    else begin
      failures++;
      $error("lane %0d: root-table response with tag %0d not open", i, uf_rsp_tag[i]);
    end

    a_edge_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        edge_req_valid[i]
    ) && (!edge_req_valid[i] || !$isunknown(
        {edge_req_op[i], edge_req_edge[i], edge_req_tag[i]}
    )))
    else begin
      failures++;
      $error("lane %0d: unknown edge request", i);
    end

    a_edge_held :
    assert property (@(posedge clk) disable iff (!rst_n || drop || clear)
        edge_req_valid[i] && !edge_req_ready[i] |=> edge_req_valid[i] &&
        edge_request === edge_request_q)
    else begin
      failures++;
      $error("lane %0d: edge request withdrawn or changed before it was taken", i);
    end

    a_edge_ops :
    assert property (@(posedge clk) disable iff (!rst_n)
        edge_req_valid[i] |-> phase == PHASE_GROW && edge_req_op[i] != EDGE_READ)
    else begin
      failures++;
      $error("lane %0d: edge request out of place", i);
    end

    a_edge_write_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        edge_req_valid[i] && edge_req_op[i] == EDGE_WRITE |->
        edge_req_wdata[i].stored && !edge_req_wdata[i].forest &&
        (edge_req_wdata[i].frozen != edge_req_wdata[i].grown))
    else begin
      failures++;
      $error("lane %0d: edge written neither frozen nor grown", i);
    end

    a_edge_tag_free :
    assert property (@(posedge clk) disable iff (!rst_n || drop || clear)
        edge_fire[i] && !edge_req_tag[i][TagOwnBit] |-> edge_open[i][edge_req_tag[i]] == 0)
    else begin
      failures++;
      $error("lane %0d: edge tag %0d reused while open", i, edge_req_tag[i]);
    end

    a_edge_response_expected :
    assert property (@(posedge clk) disable iff (!rst_n || drop || clear)
        edge_rsp_valid[i] |-> edge_open[i][edge_rsp_tag[i]] != 0)
    else begin
      failures++;
      $error("lane %0d: edge response with tag %0d not open", i, edge_rsp_tag[i]);
    end

    // an even cluster, or one at the boundary, never grows
    a_grow_from_active :
    assert property (@(posedge clk) disable iff (!rst_n || drop || clear)
        uf_fire[i] && uf_req_op[i] == UF_UNITE |-> step_unite && unite_ok[i])
    else begin
      failures++;
      $error("lane %0d: edge (%0d, %0d) grown without an active endpoint cluster", i, uf_req_a[i],
             uf_req_b[i]);
    end
  end

endmodule
