bind sar_bpd_check sar_bpd_check_chk #(
    .RowWidth(RowWidth)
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
    .read_req(read_req),
    .write_req(write_req),
    .store_req(store.req),
    .store_we(store.we),
    .store_addr(store.addr),
    .store_wdata(store.wdata),
    .bank_left(bank_left),
    .bank_right(bank_right),
    .bank_own(bank_own),
    .bank_below(bank_below),
    .bank_open(bank_open)
);
