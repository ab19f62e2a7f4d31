bind sar_rfs_disc sar_rfs_disc_chk #(
    .QubitFieldWidth(QubitFieldWidth)
) u_disc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_iq_tvalid(s_iq_tvalid),
    .beat_qubit(s_iq_tdata[QubitFieldWidth-1:0]),
    .readout_en(table_win.readout_en),
    .table_req(table_win.req),
    .result_valid(result.valid),
    .result_qubit(result.qubit),
    .result_bit(result.bit_value),
    .iq(counters.iq),
    .iq_drop(counters.iq_drop),
    .operand_valid(operand_valid_q),
    .operand_i(operand_i_q),
    .operand_q(operand_q_q),
    .weight_i(weight_i_q),
    .weight_q(weight_q_q),
    .operand_threshold(operand_threshold_q)
);
