bind sar_uf sar_uf_chk #(
    .RECORDS (RECORDS),
    .BOUNDARY(BOUNDARY),
    .LANES   (LANES),
    .SLOTS   (Slots)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(ctrl.phase),
    .abort(ctrl.abort),
    .clear(ctrl.clear),
    .uf_idle(ctrl.uf_idle),
    .compress_enable(compress_enable),
    .slot_start(slot_start),
    .slot_busy(slot_busy),
    .grow_req_valid(grow_lanes.req_valid),
    .grow_req_ready(grow_lanes.req_ready),
    .grow_req_op(grow_lanes.req_op),
    .grow_req_a(grow_lanes.req_a),
    .grow_req_b(grow_lanes.req_b),
    .grow_req_tag(grow_lanes.req_tag),
    .grow_req_peel(grow_lanes.req_peel),
    .grow_rsp_valid(grow_lanes.rsp_valid),
    .grow_rsp_tag(grow_lanes.rsp_tag),
    .grow_rsp(grow_lanes.rsp),
    .peel_req_valid(peel_lanes.req_valid),
    .peel_req_ready(peel_lanes.req_ready),
    .peel_req_op(peel_lanes.req_op),
    .peel_req_a(peel_lanes.req_a),
    .peel_req_b(peel_lanes.req_b),
    .peel_req_tag(peel_lanes.req_tag),
    .peel_req_peel(peel_lanes.req_peel),
    .peel_rsp_valid(peel_lanes.rsp_valid),
    .peel_rsp_tag(peel_lanes.rsp_tag),
    .peel_rsp(peel_lanes.rsp)
);

bind sar_uf_bank sar_uf_bank_chk #(
    .SLOTS      (SLOTS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .compress_enable(compress_enable),
    .queue_push(queue_push),
    .queue_pop(queue_pop),
    .queue_count(queue_count_q),
    .read_request(read_request),
    .read_grant(read_grant),
    .writeback_request(writeback_request),
    .writeback_issue(writeback_issue),
    .mem_valid(mem_valid_q),
    .mem_enable(mem_enable),
    .mem_kind(mem_kind_q),
    .result_valid(result_valid)
);

bind sar_uf_buffer sar_uf_buffer_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .write_valid(write_valid),
    .write_pair(write_pair),
    .winner_vertex(write_b_wins ? write_b.vertex : write_a.vertex),
    .write_a_vertex(write_a.vertex),
    .write_b_vertex(write_b.vertex),
    .write_a_hit(hit_a),
    .write_b_hit(hit_b),
    .valid(valid_q),
    .dirty(dirty_q),
    .pending(pending_q),
    .vertex(vertex_q),
    .place_a(place_a),
    .place_b(place_b),
    .updated(updated_q),
    .issued(issued),
    .landed(landed)
);
