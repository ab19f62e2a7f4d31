bind sar_bpd_var sar_bpd_var_chk #(
    .Slices(Slices)
) u_var_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot(slot.slot),
    .c2v_slot(c2v.slot),
    .c2v_msg(c2v.msg),
    .v2c_slot(v2c.slot),
    .v2c_msg(v2c.msg),
    .v2c_decision(v2c.decision),
    .flip(dec.flip),
    .carry(dec.carry),
    .store_req(store_req_q),
    .store_we(store_we_q),
    .store_addr(store_addr_q),
    .write_row(write_row)
);
