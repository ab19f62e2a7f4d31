module sar_peel
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sar_ctrl_if.peel ctrl,
    sar_seedrd_if.reader seeds,
    sar_vtx_if.client vtx,
    sar_uf_if.client uf,
    sar_corr_if.src corr
);

  localparam int unsigned ContextWidth = $clog2(Contexts);

  typedef logic [DefectCountWidth-1:0] seq_t;
  typedef logic [ContextWidth-1:0] context_t;

  logic active;

  // seed fetch
  seq_t seed_next;
  logic seed_read;
  logic seed_pending;
  logic seed_valid;
  coord_t seed_vertex;
  seq_t seed_seq;
  logic seed_take;
  logic seeds_done;
  seq_t turn;

  // contexts
  logic [Contexts-1:0] ctx_idle;
  logic [Contexts-1:0] ctx_load;
  logic [Contexts-1:0] ctx_claim_pending;
  vertex_t ctx_root[Contexts];
  logic [Contexts-1:0] ctx_conflict;
  logic [Contexts-1:0] ctx_turn_done;
  logic [Contexts-1:0] ctx_query_valid;
  logic [Contexts-1:0] ctx_query_ready;
  coord_t ctx_query_vertex[Contexts];
  logic [Contexts-1:0] ctx_edges_valid;
  logic [Contexts-1:0] ctx_emit_valid;
  logic [Contexts-1:0] ctx_emit_ready;
  edge_ref_t ctx_emit_edge[Contexts];
  logic [Contexts-1:0] ctx_fail;

  // arbiters
  context_t query_last;
  context_t query_grant;
  logic query_held;
  context_t query_held_grant;
  logic query_any;
  context_t emit_last;
  context_t emit_grant;
  logic emit_any;

  logic done_now;

  // phase
  assign seeds_done = seed_next == seeds.count && !seed_pending && !seed_valid;
  assign done_now   = active && seeds_done && (&ctx_idle) && ctx_emit_valid == '0 && !corr.valid;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.abort || ctrl.clear) begin
      active <= 1'b0;
      ctrl.peel_done <= 1'b0;
    end else begin
      ctrl.peel_done <= done_now;
      if (ctrl.peel_start) begin
        active <= 1'b1;
      end else if (done_now) begin
        active <= 1'b0;
      end
    end
  end

  assign ctrl.peel_idle = !active && (&ctx_idle) && !seed_pending && ctx_emit_valid == '0 &&
      !corr.valid;
  assign ctrl.fail_peel = |ctx_fail;

  // seeds in ascending order, handed to the lowest idle context
  assign seed_take = seed_valid && ctx_idle != '0;
  assign seed_read = active && !seed_pending && (!seed_valid || seed_take) &&
      seed_next < seeds.count;
  assign seeds.req = seed_read;
  assign seeds.index = seed_next[DefectCountWidth-2:0];

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.abort || ctrl.clear) begin
      seed_next <= '0;
      seed_pending <= 1'b0;
      seed_valid <= 1'b0;
      turn <= '0;
    end else begin
      seed_pending <= seed_read;
      if (seed_read) begin
        seed_next <= seed_next + seq_t'(1);
        seed_seq  <= seed_next;
      end
      if (seed_pending) begin
        seed_valid  <= 1'b1;
        seed_vertex <= seeds.rdata;
      end else if (seed_take) begin
        seed_valid <= 1'b0;
      end
      if (ctx_turn_done != '0) begin
        turn <= turn + seq_t'(1);
      end
    end
  end

  always_comb begin
    ctx_load = '0;
    for (int unsigned c = Contexts; c > 0; c--) begin
      if (ctx_idle[c-1]) begin
        ctx_load = '0;
        ctx_load[c-1] = seed_take;
      end
    end
  end

  // a claim may not pass an earlier claim on the same root that is still in flight
  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      ctx_conflict[c] = 1'b0;
      for (int unsigned d = 0; d < Contexts; d++) begin
        if (d != c && ctx_claim_pending[d] && ctx_root[d] == ctx_root[c]) begin
          ctx_conflict[c] = 1'b1;
        end
      end
    end
  end

  // search contexts
  for (genvar c = 0; c < Contexts; c++) begin : g_ctx
    assign ctx_edges_valid[c] = vtx.rsp_valid && vtx.rsp_tag[ContextWidth-1:0] == context_t'(c);

    sar_peel_ctx u_ctx (
        .clk(clk),
        .rst_n(rst_n),
        .flush(ctrl.abort || ctrl.clear),
        .seed_load(ctx_load[c]),
        .seed_vertex(seed_vertex),
        .seed_seq(seed_seq),
        .turn(turn),
        .root_conflict(ctx_conflict[c]),
        .idle(ctx_idle[c]),
        .claim_pending(ctx_claim_pending[c]),
        .claim_root(ctx_root[c]),
        .turn_done(ctx_turn_done[c]),
        .uf_req_valid(uf.req_valid[c]),
        .uf_req_ready(uf.req_ready[c]),
        .uf_req_op(uf.req_op[c]),
        .uf_req_a(uf.req_a[c]),
        .uf_req_tag(uf.req_tag[c]),
        .uf_req_peel(uf.req_peel[c]),
        .uf_rsp_valid(uf.rsp_valid[c]),
        .uf_rsp_tag(uf.rsp_tag[c]),
        .uf_rsp(uf.rsp[c]),
        .query_valid(ctx_query_valid[c]),
        .query_ready(ctx_query_ready[c]),
        .query_vertex(ctx_query_vertex[c]),
        .edges_valid(ctx_edges_valid[c]),
        .edges(vtx.rsp_edges),
        .emit_valid(ctx_emit_valid[c]),
        .emit_ready(ctx_emit_ready[c]),
        .emit_edge(ctx_emit_edge[c]),
        .fail(ctx_fail[c])
    );

    assign uf.req_b[c] = vertex_t'(BoundaryVertex);
  end

  // incident-edge queries, round robin
  // A request that waits for ready keeps its grant, so the server sees it unchanged.
  always_comb begin
    query_any   = ctx_query_valid != '0;
    query_grant = query_last;
    for (int unsigned k = Contexts; k > 0; k--) begin
      if (ctx_query_valid[query_last+context_t'(k)]) begin
        query_grant = query_last + context_t'(k);
      end
    end
    if (query_held) begin
      query_grant = query_held_grant;
    end
  end

  assign vtx.req_valid = query_any;
  assign vtx.req_vertex = ctx_query_vertex[query_grant];
  assign vtx.req_expand = 1'b0;
  assign vtx.req_tag = tag_t'(query_grant);

  always_comb begin
    ctx_query_ready = '0;
    ctx_query_ready[query_grant] = query_any && vtx.req_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.abort || ctrl.clear) begin
      query_last <= context_t'(Contexts - 1);
      query_held <= 1'b0;
    end else begin
      query_held <= query_any && !vtx.req_ready;
      query_held_grant <= query_grant;
      if (query_any && vtx.req_ready) begin
        query_last <= query_grant;
      end
    end
  end

  // correction edges, round robin
  always_comb begin
    emit_any   = ctx_emit_valid != '0;
    emit_grant = emit_last;
    for (int unsigned k = Contexts; k > 0; k--) begin
      if (ctx_emit_valid[emit_last+context_t'(k)]) begin
        emit_grant = emit_last + context_t'(k);
      end
    end
  end

  always_comb begin
    ctx_emit_ready = '0;
    ctx_emit_ready[emit_grant] = emit_any;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.abort || ctrl.clear) begin
      corr.valid <= 1'b0;
      emit_last  <= context_t'(Contexts - 1);
    end else begin
      corr.valid <= emit_any;
      if (emit_any) begin
        corr.edge_ref <= ctx_emit_edge[emit_grant];
        emit_last <= emit_grant;
      end
    end
  end

endmodule
