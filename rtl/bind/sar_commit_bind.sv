bind sar_commit sar_commit_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .commit_req(ctrl.commit_req),
    .commit_done(ctrl.commit_done),
    .carry_valid(carry.valid),
    .push(push),
    .pop(pop),
    .queue_count(queue_count),
    .built_failed(built.failed),
    .built_flips(built.flips),
    .built_observable(built.observable),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .rec_taken(csr.rec_taken)
);
