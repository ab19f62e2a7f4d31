bind sar_peel sar_peel_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort(ctrl.abort),
    .clear(ctrl.clear),
    .peel_start(ctrl.peel_start),
    .peel_done(ctrl.peel_done),
    .peel_idle(ctrl.peel_idle),
    .seed_count(seeds.count),
    .seed_req(seeds.req),
    .seed_index(seeds.index),
    .vtx_req_valid(vtx.req_valid),
    .vtx_req_ready(vtx.req_ready),
    .vtx_req_vertex(vtx.req_vertex),
    .vtx_req_expand(vtx.req_expand),
    .vtx_req_tag(vtx.req_tag),
    .ctx_turn_done(ctx_turn_done),
    .corr_valid(corr.valid)
);

bind sar_peel_ctx sar_peel_ctx_chk #(
    .Depth(Depth),
    .RobDepth(RobDepth),
    .EmitDepth(EmitDepth)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .idle(idle),
    .searching(searching),
    .fail(fail),
    .uf_req_valid(uf_req_valid),
    .uf_req_ready(uf_req_ready),
    .uf_req_op(uf_req_op),
    .uf_req_a(uf_req_a),
    .uf_req_tag(uf_req_tag),
    .uf_req_peel(uf_req_peel),
    .uf_rsp_peel(rsp_peel),
    .rsp_slot_valid(rob_valid[rsp_slot]),
    .rsp_slot_done(rob_done[rsp_slot]),
    .edges_valid(edges_valid),
    .fill(fill),
    .emit_valid(emit_valid),
    .emit_ready(emit_ready),
    .emit_edge(emit_edge),
    .emit_push(emit_push),
    .push_ptr(push_ptr),
    .visit_ptr(visit_ptr),
    .rob_count(rob_count),
    .emit_count(emit_count),
    .cand_valid(cand_valid),
    .cand_load(cand_load),
    .issue(issue),
    .allocate(allocate),
    .rob_full(rob_full),
    .link_missing(link_missing),
    .walk_end(walk_end),
    .seed_odd(seed_odd)
);

bind sar_peel_query sar_peel_query_chk #(
    .QueryDepth(QueryDepth)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .query_valid(query_valid),
    .query_ready(query_ready),
    .query_vertex(query_vertex),
    .qbuf_count(qbuf_count),
    .qbuf_push(qbuf_push),
    .q_count(q_count),
    .q_waiting(q_waiting),
    .fill_shadow_match(fill_tree == q_tree[q_fill_ptr] && fill_child == (q_index[q_fill_ptr] != '0)),
    .head_bypass(head_bypass),
    .head_at_fill(q_head_ptr == q_fill_ptr)
);
