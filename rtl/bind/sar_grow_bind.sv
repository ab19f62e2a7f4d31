bind sar_grow sar_grow_chk u_grow_chk (
    .clk(clk),
    .rst_n(rst_n),
    .drop(drop),
    .halted(halted_q),
    .phase(ctrl.phase),
    .grow_start(ctrl.grow_start),
    .abort(ctrl.abort),
    .clear(ctrl.clear),
    .seed_idle(ctrl.seed_idle),
    .grow_done(ctrl.grow_done),
    .grow_idle(ctrl.grow_idle),
    .fail_edge(ctrl.fail_edge),
    .defect_valid(defects.valid),
    .defect_ready(defects.ready),
    .defect_vertex(defects.vertex),
    .query_valid(vtx.req_valid),
    .query_ready(vtx.req_ready),
    .query_vertex(vtx.req_vertex),
    .query_expand(vtx.req_expand),
    .query_tag(vtx.req_tag),
    .query_rsp_valid(vtx.rsp_valid),
    .uf_req_valid(uf.req_valid),
    .uf_req_ready(uf.req_ready),
    .uf_req_op(uf.req_op),
    .uf_req_a(uf.req_a),
    .uf_req_b(uf.req_b),
    .uf_req_tag(uf.req_tag),
    .uf_rsp_valid(uf.rsp_valid),
    .uf_rsp_tag(uf.rsp_tag),
    .uf_rsp(uf.rsp),
    .edge_req_valid(edges.req_valid),
    .edge_req_ready(edges.req_ready),
    .edge_req_op(edges.req_op),
    .edge_req_edge(edges.req_edge),
    .edge_req_wdata(edges.req_wdata),
    .edge_req_tag(edges.req_tag),
    .edge_rsp_valid(edges.rsp_valid),
    .edge_rsp_tag(edges.rsp_tag),
    .step_start(state_q == GROW_CHECK),
    .step_search(state_q == GROW_EXPAND || state_q == GROW_SORT),
    .step_unite(state_q == GROW_UNITE),
    .lane_bump({
      g_lane[3].u_lane.u_walk.bump_q,
      g_lane[2].u_lane.u_walk.bump_q,
      g_lane[1].u_lane.u_walk.bump_q,
      g_lane[0].u_lane.u_walk.bump_q
    }),
    .lane_stack({
      g_lane[3].u_lane.u_walk.stack_q,
      g_lane[2].u_lane.u_walk.stack_q,
      g_lane[1].u_lane.u_walk.stack_q,
      g_lane[0].u_lane.u_walk.stack_q
    }),
    .active_count(active_q),
    .alloc_fail({
      g_lane[3].u_lane.alloc_fail,
      g_lane[2].u_lane.alloc_fail,
      g_lane[1].u_lane.alloc_fail,
      g_lane[0].u_lane.alloc_fail
    })
);

bind sar_grow_lane sar_grow_lane_chk #(
    .INSERT_DEPTH(InsertDepth)
) u_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .drop(drop),
    .take(take),
    .quiet(!walk_busy && job_free == '1 && insert_count_q == '0 && writes_q == '0),
    .insert_push(insert_push),
    .insert_pop(insert_pop),
    .insert_count(int'(insert_count_q)),
    .alloc_fail(alloc_fail),
    .overflow(overflow),
    .uf_rsp_hit(uf_rsp_hit),
    .uf_rsp_expected(job_q[uf_rsp_job].busy &&
                     (uf_rsp_which ? job_q[uf_rsp_job].wait_b : job_q[uf_rsp_job].wait_a)),
    .edge_rsp_hit(edge_rsp_hit),
    .edge_rsp_expected(job_q[edge_rsp_job].busy && job_q[edge_rsp_job].wait_unfreeze),
    .write_ack(edge_rsp_valid && edge_rsp_tag[TagOwnBit]),
    .writes(int'(writes_q))
);

bind sar_grow_walk sar_grow_walk_chk u_walk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .bump(bump_q),
    .stack(stack_q),
    .free_push(retire_free),
    .free_index(retire_index),
    .alloc_pop(alloc_stack),
    .link_valid(link_valid_q),
    .link_index(link_index),
    .read_go(read_go),
    .read_index(walk_ptr_q[read_side])
);
