module tb_grow_graph
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic clear,
    input logic top_open,
    input round_t last_round,
    input weight_t weights[EdgeClasses],
    input int unsigned stall_percent,
    input int unsigned max_latency,
    sar_vtx_if.server vtx,
    sar_edge_if.server edges
);

  typedef struct {
    longint unsigned due;
    tag_t tag;
    incident_t found[IncidentSlots];
  } query_t;

  typedef struct {
    longint unsigned due;
    tag_t tag;
    edge_state_t state;
  } answer_t;

  edge_state_t state[Edges];
  query_t queries[$];
  answer_t answers[Lanes][$];
  longint unsigned now = 0;
  int unsigned errors = 0;
  int unsigned query_count = 0;
  int unsigned edge_ops = 0;

  function automatic void fail(string text);
    errors++;
    $error("graph stand-in: %s", text);
  endfunction

  function automatic void reset_state();
    for (int unsigned e = 0; e < Edges; e++) begin
      state[e] = '0;
    end
  endfunction

  function automatic bit same_vertex(coord_t x, coord_t y);
    return x.round == y.round && x.row == y.row && x.slot == y.slot;
  endfunction

  function automatic void serve_query(coord_t v, logic expand, ref incident_t found[IncidentSlots]);
    logic [IncidentSlots-1:0] ok;
    edge_ref_t e;
    coord_t lower;
    coord_t upper;
    logic boundary;
    int unsigned address;
    query_count++;
    if (v.round > last_round || v.row >= 4'(CheckRows) || v.slot >= 3'(CheckSlots)) begin
      fail($sformatf("query of vertex (%0d, %0d, %0d) outside the window", v.round, v.row, v.slot));
    end
    ok = incident_valid(v, last_round, top_open);
    for (int unsigned i = 0; i < IncidentSlots; i++) begin
      found[i] = '0;
      if (ok[i]) begin
        e = incident_edge(v, i);
        lower = edge_lower(e);
        upper = edge_upper(e, last_round, top_open, boundary);
        address = int'(edge_addr(e));
        found[i].valid = 1'b1;
        found[i].edge_ref = e;
        found[i].edge_class = edge_class(e);
        found[i].other = same_vertex(lower, v) ? upper : lower;
        found[i].other_boundary = same_vertex(lower, v) && boundary;
        found[i].state = state[address];
        if (!same_vertex(lower, v) && !(same_vertex(upper, v) && !boundary)) begin
          fail($sformatf("edge %0d is not incident to the queried vertex", address));
        end
        if (expand) begin
          if (!state[address].stored) begin
            state[address].stored = 1'b1;
            state[address].remaining = weights[found[i].edge_class];
            // a fresh edge reports the weight it was stored with
            found[i].state.remaining = weights[found[i].edge_class];
          end
          state[address].frozen = 1'b0;
        end
      end
    end
  endfunction

  function automatic edge_state_t serve_edge(edge_op_e op, edge_ref_t e, edge_state_t wdata);
    int unsigned address;
    edge_state_t prior;
    edge_ops++;
    if (!edge_exists(e, last_round, top_open)) begin
      fail("operation on an edge outside the window");
      return '0;
    end
    address = int'(edge_addr(e));
    prior   = state[address];
    unique case (op)
      EDGE_READ: ;
      EDGE_WRITE: state[address] = wdata;
      EDGE_UNFREEZE: state[address].frozen = 1'b0;
      default: fail("unknown edge operation");
    endcase
    return prior;
  endfunction

  initial begin
    reset_state();
    vtx.req_ready   = 1'b0;
    vtx.rsp_valid   = 1'b0;
    edges.req_ready = '0;
    edges.rsp_valid = '0;
  end

  // queries answer in order, edge operations in any order, each taking effect when accepted
  always @(posedge clk) begin
    query_t q;
    int pick;
    now++;
    if (!rst_n || clear) begin
      reset_state();
    end
    if (!rst_n || clear || abort) begin
      queries.delete();
      for (int i = 0; i < Lanes; i++) begin
        answers[i].delete();
      end
    end else begin
      if (vtx.req_valid && vtx.req_ready) begin
        q.due = now + longint'($urandom_range(max_latency, 1));
        q.tag = vtx.req_tag;
        serve_query(vtx.req_vertex, vtx.req_expand, q.found);
        queries.push_back(q);
      end
      for (int i = 0; i < Lanes; i++) begin
        if (edges.req_valid[i] && edges.req_ready[i]) begin
          answers[i].push_back(
              '{due: now + longint'($urandom_range(max_latency, 1)), tag: edges.req_tag[i],
              state: serve_edge(edges.req_op[i], edges.req_edge[i], edges.req_wdata[i])});
        end
      end
    end

    vtx.rsp_valid <= 1'b0;
    if (queries.size() != 0 && queries[0].due <= now) begin
      vtx.rsp_valid <= 1'b1;
      vtx.rsp_tag   <= queries[0].tag;
      vtx.rsp_edges <= queries[0].found;
      void'(queries.pop_front());
    end
    vtx.req_ready <= rst_n && $urandom_range(99) >= stall_percent;

    for (int i = 0; i < Lanes; i++) begin
      edges.rsp_valid[i] <= 1'b0;
      pick = -1;
      for (int k = 0; k < answers[i].size(); k++) begin
        if (answers[i][k].due <= now && (pick < 0 || $urandom_range(1) == 1)) begin
          pick = k;
        end
      end
      if (pick >= 0) begin
        edges.rsp_valid[i] <= 1'b1;
        edges.rsp_tag[i]   <= answers[i][pick].tag;
        edges.rsp_rdata[i] <= answers[i][pick].state;
        answers[i].delete(pick);
      end
      edges.req_ready[i] <= rst_n && $urandom_range(99) >= stall_percent;
    end
  end

endmodule
