module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [63:0] wd_in,
    input  logic [ 6:0] addr_in,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic        clk
);

  sar_ram_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule
