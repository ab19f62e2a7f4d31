module tb_rfs_system
  import sar_rfs_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        s_iq_tvalid,
    output logic                        s_iq_tready,
    input  logic [         IqWidth-1:0] s_iq_tdata,
    output logic [           Ports-1:0] ev_valid,
    output logic [ Ports*MaskWidth-1:0] ev_mask,
    output logic [ Ports*CodeWidth-1:0] ev_code,
    input  logic                        trig_in,
    output logic                        irq,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [    ApbAddrWidth-1:0] paddr,
    input  logic [                31:0] pwdata,
    input  logic [                 3:0] pstrb,
    input  logic [                 2:0] pprot,
    output logic [                31:0] prdata,
    output logic                        pready,
    output logic                        pslverr,
    output logic                        syn_x_tvalid,
    output logic                        syn_x_tready,
    output logic [        SynWidth-1:0] syn_x_tdata,
    output logic                        syn_z_tvalid,
    output logic                        syn_z_tready,
    output logic [        SynWidth-1:0] syn_z_tdata,
    output logic                        rec_x_tvalid,
    output logic                        rec_x_tready,
    output logic [     RecordWidth-1:0] rec_x_tdata,
    output logic                        rec_x_tlast,
    output logic                        rec_z_tvalid,
    output logic                        rec_z_tready,
    output logic [     RecordWidth-1:0] rec_z_tdata,
    output logic                        rec_z_tlast
);

  // decoder registers stay at their reset values
  localparam int unsigned DecoderAddrWidth = sar_pkg::ApbAddrWidth;

  logic [31:0] x_prdata;
  logic x_pready;
  logic x_pslverr;
  logic [31:0] z_prdata;
  logic z_pready;
  logic z_pslverr;

  sar_rfs u_rfs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_iq_tvalid   (s_iq_tvalid),
      .s_iq_tready   (s_iq_tready),
      .s_iq_tdata    (s_iq_tdata),
      .m_syn_x_tvalid(syn_x_tvalid),
      .m_syn_x_tready(syn_x_tready),
      .m_syn_x_tdata (syn_x_tdata),
      .m_syn_z_tvalid(syn_z_tvalid),
      .m_syn_z_tready(syn_z_tready),
      .m_syn_z_tdata (syn_z_tdata),
      .s_rec_x_tvalid(rec_x_tvalid),
      .s_rec_x_tready(rec_x_tready),
      .s_rec_x_tdata (rec_x_tdata),
      .s_rec_x_tlast (rec_x_tlast),
      .s_rec_z_tvalid(rec_z_tvalid),
      .s_rec_z_tready(rec_z_tready),
      .s_rec_z_tdata (rec_z_tdata),
      .s_rec_z_tlast (rec_z_tlast),
      .ev_valid      (ev_valid),
      .ev_mask       (ev_mask),
      .ev_code       (ev_code),
      .trig_in       (trig_in),
      .irq           (irq),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr)
  );

  sar_ufd u_ufd_x (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(syn_x_tvalid),
      .s_axis_tready(syn_x_tready),
      .s_axis_tdata (syn_x_tdata),
      .m_axis_tvalid(rec_x_tvalid),
      .m_axis_tready(rec_x_tready),
      .m_axis_tdata (rec_x_tdata),
      .m_axis_tlast (rec_x_tlast),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        ({DecoderAddrWidth{1'b0}}),
      .pwdata       (32'h0),
      .pstrb        (4'h0),
      .pprot        (3'h0),
      .prdata       (x_prdata),
      .pready       (x_pready),
      .pslverr      (x_pslverr)
  );

  sar_ufd u_ufd_z (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(syn_z_tvalid),
      .s_axis_tready(syn_z_tready),
      .s_axis_tdata (syn_z_tdata),
      .m_axis_tvalid(rec_z_tvalid),
      .m_axis_tready(rec_z_tready),
      .m_axis_tdata (rec_z_tdata),
      .m_axis_tlast (rec_z_tlast),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        ({DecoderAddrWidth{1'b0}}),
      .pwdata       (32'h0),
      .pstrb        (4'h0),
      .pprot        (3'h0),
      .prdata       (z_prdata),
      .pready       (z_pready),
      .pslverr      (z_pslverr)
  );

endmodule
