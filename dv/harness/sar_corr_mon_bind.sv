bind sar_ufd sar_corr_mon u_corr_mon (
    .clk(clk),
    .rst_n(rst_n),
    .corr(corr),
    .carry(carry),
    .ctrl(ctrl)
);
