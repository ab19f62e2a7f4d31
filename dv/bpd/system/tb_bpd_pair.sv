module tb_bpd_pair #(
    parameter int unsigned BeatWidth = 128,
    parameter int unsigned RecordWidth = 256,
    parameter int unsigned ApbAddrWidth = 12
) (
    input logic clk,
    input logic rst_n,
    input logic x_s_axis_tvalid,
    output logic x_s_axis_tready,
    input logic [BeatWidth-1:0] x_s_axis_tdata,
    output logic x_m_axis_tvalid,
    input logic x_m_axis_tready,
    output logic [RecordWidth-1:0] x_m_axis_tdata,
    output logic x_m_axis_tlast,
    input logic x_psel,
    input logic x_penable,
    input logic x_pwrite,
    input logic [ApbAddrWidth-1:0] x_paddr,
    input logic [31:0] x_pwdata,
    input logic [3:0] x_pstrb,
    input logic [2:0] x_pprot,
    output logic [31:0] x_prdata,
    output logic x_pready,
    output logic x_pslverr,
    output logic x_irq,
    input logic z_s_axis_tvalid,
    output logic z_s_axis_tready,
    input logic [BeatWidth-1:0] z_s_axis_tdata,
    output logic z_m_axis_tvalid,
    input logic z_m_axis_tready,
    output logic [RecordWidth-1:0] z_m_axis_tdata,
    output logic z_m_axis_tlast,
    input logic z_psel,
    input logic z_penable,
    input logic z_pwrite,
    input logic [ApbAddrWidth-1:0] z_paddr,
    input logic [31:0] z_pwdata,
    input logic [3:0] z_pstrb,
    input logic [2:0] z_pprot,
    output logic [31:0] z_prdata,
    output logic z_pready,
    output logic z_pslverr,
    output logic z_irq
);

  // X-type checks, which see Z errors
  sar_bpd #(
      .CheckType(0)
  ) u_x (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(x_s_axis_tvalid),
      .s_axis_tready(x_s_axis_tready),
      .s_axis_tdata(x_s_axis_tdata),
      .m_axis_tvalid(x_m_axis_tvalid),
      .m_axis_tready(x_m_axis_tready),
      .m_axis_tdata(x_m_axis_tdata),
      .m_axis_tlast(x_m_axis_tlast),
      .psel(x_psel),
      .penable(x_penable),
      .pwrite(x_pwrite),
      .paddr(x_paddr),
      .pwdata(x_pwdata),
      .pstrb(x_pstrb),
      .pprot(x_pprot),
      .prdata(x_prdata),
      .pready(x_pready),
      .pslverr(x_pslverr),
      .irq(x_irq)
  );

  // Z-type checks, which see X errors
  sar_bpd #(
      .CheckType(1)
  ) u_z (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(z_s_axis_tvalid),
      .s_axis_tready(z_s_axis_tready),
      .s_axis_tdata(z_s_axis_tdata),
      .m_axis_tvalid(z_m_axis_tvalid),
      .m_axis_tready(z_m_axis_tready),
      .m_axis_tdata(z_m_axis_tdata),
      .m_axis_tlast(z_m_axis_tlast),
      .psel(z_psel),
      .penable(z_penable),
      .pwrite(z_pwrite),
      .paddr(z_paddr),
      .pwdata(z_pwdata),
      .pstrb(z_pstrb),
      .pprot(z_pprot),
      .prdata(z_prdata),
      .pready(z_pready),
      .pslverr(z_pslverr),
      .irq(z_irq)
  );
endmodule
