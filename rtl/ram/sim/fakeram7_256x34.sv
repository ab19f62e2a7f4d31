module fakeram7_256x34 (
    output logic [33:0] rd_out,
    input  logic [33:0] wd_in,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic        clk
);

  sar_ram_model #(
      .WIDTH(34),
      .DEPTH(256)
  ) u_model (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule
