bind sar_ingest sar_ingest_chk u_ingest_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .beat_valid(beat_valid_q),
    .beat_wait(beat_wait),
    .accept(accept),
    .alloc(alloc),
    .slot_count(count_q),
    .release_count(release_count),
    .window_open(window_open),
    .win_end(win.win_end),
    .open(ctrl.open),
    .open_req(win.open_req),
    .seq_close(win.seq_close),
    .head_ready(head_ready),
    .defects_valid(defects.valid)
);

bind sar_ingest_extract sar_ingest_extract_chk u_extract_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .defect_valid(defects.valid),
    .defect_ready(defects.ready),
    .defect_vertex(defects.vertex),
    .count(count_q),
    .write(write_q),
    .seed_req(seeds.req),
    .fail_defect(fail_defect)
);
