bind sar_bpd_var sar_bpd_var_chk u_var_chk (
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
    .read_req(read_req),
    .write_req(write_req),
    .bank_req({g_bank[2].port.req, g_bank[1].port.req, g_bank[0].port.req}),
    .bank_we({g_bank[2].port.we, g_bank[1].port.we, g_bank[0].port.we}),
    .bank_addr('{g_bank[0].port.addr, g_bank[1].port.addr, g_bank[2].port.addr}),
    .write_row(write_row)
);
