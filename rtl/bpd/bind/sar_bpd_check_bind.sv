bind sar_bpd_check sar_bpd_check_chk #(
    .RowWidth(RowWidth),
    .Slices  (Slices),
    .Groups  (Groups)
) u_check_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot(slot.slot),
    .c2v_slot(c2v.slot),
    .c2v_msg(c2v.msg),
    .v2c_slot(v2c.slot),
    .v2c_msg(v2c.msg),
    .pass_done(pass.done),
    .pass_converged(pass.converged),
    .pass_parity(pass.parity),
    .det_req(det.req),
    .det_round(det.round),
    .write_req(write_req),
    .store_req(store_req_q),
    .store_we(store_we_q),
    .store_addr(store_addr_q),
    .store_wdata(write_row),
    .bank_left({bank_left_q[1][0], bank_left_q[0][0]}),
    .bank_right({bank_right_q[1][0], bank_right_q[0][0]}),
    .bank_own({bank_own_q[1][0], bank_own_q[0][0]}),
    .bank_below({bank_below_q[1][0], bank_below_q[0][0]}),
    .bank_open({bank_open_q[1][0], bank_open_q[0][0]}),
    .control_copies(
    '{
        bank_left_q[0],
        bank_right_q[0],
        bank_own_q[0],
        bank_below_q[0],
        bank_open_q[0],
        bank_left_q[1],
        bank_right_q[1],
        bank_own_q[1],
        bank_below_q[1],
        bank_open_q[1],
        bank_meas_q[0],
        bank_meas_q[1]
    }
    )
);
