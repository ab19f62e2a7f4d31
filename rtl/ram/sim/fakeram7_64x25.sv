module fakeram7_64x25 (
    output logic [24:0] rd_out,
    input  logic [24:0] wd_in,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic        clk
);

  sar_ram_model #(
      .WIDTH(25),
      .DEPTH(64)
  ) u_model (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule
