module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [38:0] wd_in,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic        clk
);

  sar_ram_model #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_model (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule
