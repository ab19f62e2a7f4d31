module sar_rfs
  import sar_rfs_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         s_iq_tvalid,
    output logic                         s_iq_tready,
    input  logic [          IqWidth-1:0] s_iq_tdata,
    output logic                         m_syn_x_tvalid,
    input  logic                         m_syn_x_tready,
    output logic [         SynWidth-1:0] m_syn_x_tdata,
    output logic                         m_syn_z_tvalid,
    input  logic                         m_syn_z_tready,
    output logic [         SynWidth-1:0] m_syn_z_tdata,
    input  logic                         s_rec_x_tvalid,
    output logic                         s_rec_x_tready,
    input  logic [      RecordWidth-1:0] s_rec_x_tdata,
    input  logic                         s_rec_x_tlast,
    input  logic                         s_rec_z_tvalid,
    output logic                         s_rec_z_tready,
    input  logic [      RecordWidth-1:0] s_rec_z_tdata,
    input  logic                         s_rec_z_tlast,
    output logic [            Ports-1:0] ev_valid,
    output logic [  Ports*MaskWidth-1:0] ev_mask,
    output logic [  Ports*CodeWidth-1:0] ev_code,
    input  logic                         trig_in,
    output logic                         irq,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic [     ApbAddrWidth-1:0] paddr,
    input  logic [                 31:0] pwdata,
    input  logic [                  3:0] pstrb,
    input  logic [                  2:0] pprot,
    output logic [                 31:0] prdata,
    output logic                         pready,
    output logic                         pslverr
);

  sar_rfs_res_if result ();
  sar_rfs_evq_if events ();
  sar_rfs_pend_if pending ();
  sar_rfs_cond_if cond ();
  sar_rfs_frm_if frame ();
  sar_rfs_sent_if sent ();
  sar_rfs_ctl_if ctl ();
  sar_rfs_win_if #(.AddrWidth(ProgramAddrWidth + 1)) program_win ();
  sar_rfs_tab_if table_win ();
  sar_rfs_grp_if groups ();
  sar_rfs_cnt_if counters ();

  logic                       syn_x_valid;
  logic                       syn_z_valid;
  logic [          Ports-1:0] event_valid;
  logic [Ports*MaskWidth-1:0] event_mask;
  logic [Ports*CodeWidth-1:0] event_code;
  logic                       irq_raw;

  // the streams that the block only reads take a beat in every cycle out of reset
  assign s_iq_tready = rst_n;
  assign s_rec_x_tready = rst_n;
  assign s_rec_z_tready = rst_n;

  // registered outputs are forced low from the first cycle of a reset, before its edge
  assign m_syn_x_tvalid = syn_x_valid && rst_n;
  assign m_syn_z_tvalid = syn_z_valid && rst_n;
  assign ev_valid = event_valid & {Ports{rst_n}};
  assign ev_mask = event_mask & {(Ports * MaskWidth){rst_n}};
  assign ev_code = event_code & {(Ports * CodeWidth){rst_n}};
  assign irq = irq_raw && rst_n;

  sar_rfs_disc u_disc (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_iq_tvalid(s_iq_tvalid),
      .s_iq_tdata (s_iq_tdata),
      .result     (result),
      .table_win  (table_win),
      .counters   (counters)
  );

  sar_rfs_result u_result (
      .clk   (clk),
      .rst_n (rst_n),
      .result(result),
      .cond  (cond),
      .frame (frame),
      .groups(groups)
  );

  sar_rfs_round u_round (
      .clk           (clk),
      .rst_n         (rst_n),
      .result        (result),
      .pending       (pending),
      .sent          (sent),
      .counters      (counters),
      .m_syn_x_tvalid(syn_x_valid),
      .m_syn_x_tready(m_syn_x_tready),
      .m_syn_x_tdata (m_syn_x_tdata),
      .m_syn_z_tvalid(syn_z_valid),
      .m_syn_z_tready(m_syn_z_tready),
      .m_syn_z_tdata (m_syn_z_tdata)
  );

  sar_rfs_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_rec_x_tvalid(s_rec_x_tvalid),
      .s_rec_x_tdata (s_rec_x_tdata),
      .s_rec_z_tvalid(s_rec_z_tvalid),
      .s_rec_z_tdata (s_rec_z_tdata),
      .sent          (sent),
      .frame         (frame),
      .counters      (counters)
  );

  sar_rfs_core u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .trig_in    (trig_in),
      .ctl        (ctl),
      .program_win(program_win),
      .events     (events),
      .pending    (pending),
      .cond       (cond),
      .frame      (frame),
      .counters   (counters)
  );

  sar_rfs_event u_event (
      .clk     (clk),
      .rst_n   (rst_n),
      .events  (events),
      .counters(counters),
      .ev_valid(event_valid),
      .ev_mask (event_mask),
      .ev_code (event_code)
  );

  sar_rfs_csr u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq_raw),
      .ctl        (ctl),
      .program_win(program_win),
      .table_win  (table_win),
      .groups     (groups),
      .frame      (frame),
      .counters   (counters)
  );
endmodule
