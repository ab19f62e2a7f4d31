module sar_bpd
  import sar_bpd_pkg::*;
#(
    parameter int unsigned CheckType = CheckX
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic [   BeatWidth-1:0] s_axis_tdata,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,
    output logic [ RecordWidth-1:0] m_axis_tdata,
    output logic                    m_axis_tlast,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [            31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq
);

  sar_bpd_slot_if issue ();
  sar_bpd_c2v_if c2v ();
  sar_bpd_v2c_if v2c ();
  sar_bpd_pass_if pass ();
  sar_bpd_det_if det ();
  sar_bpd_win_if win ();
  sar_bpd_free_if free ();
  sar_bpd_end_if window_end ();
  sar_bpd_dec_if dec ();
  sar_bpd_cfg_if cfg ();
  sar_bpd_evt_if evt ();

  sar_bpd_ingest u_ingest (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .win          (win),
      .det          (det),
      .free         (free),
      .evt          (evt)
  );

  sar_bpd_seq u_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .win       (win),
      .slot      (issue),
      .pass      (pass),
      .window_end(window_end),
      .cfg       (cfg),
      .evt       (evt)
  );

  sar_bpd_check #(
      .CheckType(CheckType)
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (issue),
      .c2v  (c2v),
      .v2c  (v2c),
      .pass (pass),
      .det  (det),
      .cfg  (cfg)
  );

  sar_bpd_var u_var (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (issue),
      .c2v  (c2v),
      .v2c  (v2c),
      .dec  (dec),
      .cfg  (cfg)
  );

  sar_bpd_commit u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .window_end   (window_end),
      .dec          (dec),
      .free         (free),
      .cfg          (cfg),
      .evt          (evt),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  sar_bpd_csr u_csr (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg),
      .evt    (evt)
  );

endmodule
