bind sar_csr sar_csr_chk u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr)
);

bind sar_csr_counter sar_csr_counter_chk #(
    .WIDTH(WIDTH)
) u_counter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .increment(increment),
    .value(value)
);
