bind sar_bpd_ingest sar_bpd_ingest_props u_ingest_props (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .win_valid(win.valid),
    .win_window(win.window),
    .win_start(win.start),
    .det_req(det.req),
    .det_round(det.round),
    .det_bits(det.bits),
    .free_valid(free.valid),
    .free_count(free.count),
    .free_carry(free.carry),
    .evt_run(evt.run),
    .evt_rounds(evt.rounds),
    .evt_queued(evt.queued)
);

bind sar_bpd_check_node sar_bpd_check_node_props u_node_props (
    .clk(clk),
    .update(update),
    .open(open),
    .detection(detection),
    .present(present),
    .edge_index(edge_index),
    .magnitude(magnitude),
    .sign(sign),
    .decision(decision),
    .min1(min1),
    .min2(min2),
    .min_edge(min_edge),
    .sign_product(sign_product),
    .signs(signs),
    .parity(parity)
);
