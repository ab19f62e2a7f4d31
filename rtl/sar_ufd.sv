module sar_ufd
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [BeatWidth-1:0] s_axis_tdata,

    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [RecordWidth-1:0] m_axis_tdata,
    output logic m_axis_tlast,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr
);

  sar_ctrl_if ctrl ();
  sar_win_if win ();
  sar_csr_if csr ();
  sar_defect_if defects ();
  sar_seedrd_if seeds ();
  sar_carry_if carry ();
  sar_corr_if corr ();
  sar_vtx_if grow_vtx ();
  sar_vtx_if peel_vtx ();
  sar_edge_if #(.PORTS(Lanes)) grow_edge ();
  sar_uf_if #(.LANES(Lanes)) grow_uf ();
  sar_uf_if #(.LANES(Contexts)) peel_uf ();

  sar_ingest u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .win(win.ingest),
      .ctrl(ctrl.ingest),
      .defects(defects.src),
      .seeds(seeds.store),
      .carry(carry.sink),
      .csr(csr.ingest)
  );

  sar_seq u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .win  (win.seq),
      .ctrl (ctrl.seq),
      .csr  (csr.seq)
  );

  sar_graph u_graph (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.graph),
      .csr(csr.graph),
      .grow_vtx(grow_vtx.server),
      .peel_vtx(peel_vtx.server),
      .grow_edge(grow_edge.server)
  );

  sar_grow u_grow (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.grow),
      .defects(defects.sink),
      .vtx(grow_vtx.client),
      .edges(grow_edge.client),
      .uf(grow_uf.client)
  );

  sar_uf u_uf (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.uf),
      .grow_lanes(grow_uf.server),
      .peel_lanes(peel_uf.server)
  );

  sar_peel u_peel (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.peel),
      .seeds(seeds.reader),
      .vtx(peel_vtx.client),
      .uf(peel_uf.client),
      .corr(corr.src)
  );

  sar_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.commit),
      .corr(corr.sink),
      .carry(carry.src),
      .csr(csr.commit),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast)
  );

  sar_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .csr(csr.csr)
  );

endmodule
