module sar_graph
  import sar_pkg::*;
  import sar_graph_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sar_ctrl_if.graph  ctrl,
    sar_csr_if.graph   csr,
    sar_vtx_if.server  grow_vtx,
    sar_vtx_if.server  peel_vtx,
    sar_edge_if.server grow_edge
);

  localparam int unsigned VertexRequester = 0;

  logic flush;
  logic serve_grow;
  logic serve_peel;

  weight_table_t active_weights_q;

  // vertex path
  logic vtx_req_valid;
  logic vtx_req_ready;
  logic vtx_cand_valid;
  bank_mask_t vtx_cand_need;
  bank_addr_t vtx_cand_addr[Banks];
  logic vtx_read_expand;
  logic [IncidentSlots-1:0] vtx_read_slot_valid;
  bank_t vtx_read_slot_bank[IncidentSlots];
  pos_t vtx_read_slot_pos[IncidentSlots];
  edge_class_t vtx_read_slot_class[IncidentSlots];
  logic vtx_rsp_valid;
  logic vtx_rsp_source;
  tag_t vtx_rsp_tag;
  incident_t vtx_rsp_edges[IncidentSlots];
  logic vtx_busy;

  // edge lanes
  logic [Lanes-1:0] lane_req_valid;
  logic [Lanes-1:0] lane_req_ready;
  logic [Lanes-1:0] lane_cand_valid;
  bank_t lane_cand_bank[Lanes];
  bank_addr_t lane_cand_addr[Lanes];
  pos_t lane_cand_pos[Lanes];
  edge_op_e lane_cand_op[Lanes];
  edge_state_t lane_cand_wdata[Lanes];
  logic [Lanes-1:0] lane_busy;

  // scheduling
  logic [RequesterCount-1:0] request;
  bank_mask_t need[RequesterCount];
  logic [RequesterCount-1:0] grant;

  // banks
  logic [Banks-1:0] issue_valid;
  logic [Banks-1:0] issue_vertex;
  bank_addr_t issue_addr[Banks];
  logic [IncidentSlots-1:0] read_slot_hit[Banks];
  edge_op_e issue_op[Banks];
  pos_t issue_pos[Banks];
  edge_state_t issue_wdata[Banks];
  edge_state_t bank_slot_state[Banks][IncidentSlots];
  edge_state_t bank_lane_state[Banks];
  bank_mask_t bank_reserved;
  bank_mask_t write_busy;
  logic [Banks-1:0] bank_active;

  assign flush = ctrl.abort || ctrl.clear;
  assign serve_grow = ctrl.phase == PHASE_SEED || ctrl.phase == PHASE_GROW;
  assign serve_peel = ctrl.phase == PHASE_PEEL;

  // active weight table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_weights_q <= WeightsReset;
    end else if (csr.apply && csr.weights_pending) begin
      active_weights_q <= csr.shadow_weights;
    end
  end

  assign csr.active_weights = active_weights_q;

  // vertex queries, from the grow port in SEED and GROW and from the peel port in PEEL
  assign vtx_req_valid = serve_peel ? peel_vtx.req_valid : serve_grow && grow_vtx.req_valid;
  assign grow_vtx.req_ready = serve_grow && vtx_req_ready;
  assign peel_vtx.req_ready = serve_peel && vtx_req_ready;

  sar_graph_vtx u_vtx (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .top_open(ctrl.top_open),
      .last_round(ctrl.last_round),
      .req_valid(vtx_req_valid),
      .req_ready(vtx_req_ready),
      .req_source(serve_peel),
      .req_vertex(serve_peel ? peel_vtx.req_vertex : grow_vtx.req_vertex),
      .req_expand(serve_peel ? peel_vtx.req_expand : grow_vtx.req_expand),
      .req_tag(serve_peel ? peel_vtx.req_tag : grow_vtx.req_tag),
      .cand_valid(vtx_cand_valid),
      .cand_need(vtx_cand_need),
      .cand_addr(vtx_cand_addr),
      .grant(grant[VertexRequester]),
      .read_expand(vtx_read_expand),
      .read_slot_valid(vtx_read_slot_valid),
      .read_slot_bank(vtx_read_slot_bank),
      .read_slot_pos(vtx_read_slot_pos),
      .read_slot_class(vtx_read_slot_class),
      .bank_slot_state(bank_slot_state),
      .rsp_valid(vtx_rsp_valid),
      .rsp_source(vtx_rsp_source),
      .rsp_tag(vtx_rsp_tag),
      .rsp_edges(vtx_rsp_edges),
      .busy(vtx_busy)
  );

  assign grow_vtx.rsp_valid = vtx_rsp_valid && !vtx_rsp_source;
  assign grow_vtx.rsp_tag   = vtx_rsp_tag;
  assign grow_vtx.rsp_edges = vtx_rsp_edges;
  assign peel_vtx.rsp_valid = vtx_rsp_valid && vtx_rsp_source;
  assign peel_vtx.rsp_tag   = vtx_rsp_tag;
  assign peel_vtx.rsp_edges = vtx_rsp_edges;

  // edge lanes
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    assign lane_req_valid[l] = serve_grow && grow_edge.req_valid[l];
    assign grow_edge.req_ready[l] = serve_grow && lane_req_ready[l];

    sar_graph_lane u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .req_valid(lane_req_valid[l]),
        .req_ready(lane_req_ready[l]),
        .req_op(grow_edge.req_op[l]),
        .req_edge(grow_edge.req_edge[l]),
        .req_wdata(grow_edge.req_wdata[l]),
        .req_tag(grow_edge.req_tag[l]),
        .cand_valid(lane_cand_valid[l]),
        .cand_bank(lane_cand_bank[l]),
        .cand_addr(lane_cand_addr[l]),
        .cand_pos(lane_cand_pos[l]),
        .cand_op(lane_cand_op[l]),
        .cand_wdata(lane_cand_wdata[l]),
        .grant(grant[l+1]),
        .bank_state(bank_lane_state),
        .rsp_valid(grow_edge.rsp_valid[l]),
        .rsp_tag(grow_edge.rsp_tag[l]),
        .rsp_rdata(grow_edge.rsp_rdata[l]),
        .busy(lane_busy[l])
    );
  end

  // bank scheduling
  always_comb begin
    request[VertexRequester] = vtx_cand_valid;
    need[VertexRequester] = vtx_cand_need;
    for (int unsigned l = 0; l < Lanes; l++) begin
      request[l+1] = lane_cand_valid[l];
      need[l+1] = bank_mask_t'(1) << lane_cand_bank[l];
    end
  end

  sar_graph_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .request(request),
      .need(need),
      .reserved(bank_reserved),
      .grant(grant)
  );

  // issue to the banks
  // The scheduler grants each bank to at most one requester.
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      issue_vertex[b] = grant[VertexRequester] && vtx_cand_need[b];
      issue_valid[b] = issue_vertex[b];
      issue_addr[b] = issue_vertex[b] ? vtx_cand_addr[b] : '0;
      issue_op[b] = EDGE_READ;
      issue_pos[b] = '0;
      issue_wdata[b] = '0;
      for (int unsigned k = 0; k < IncidentSlots; k++) begin
        read_slot_hit[b][k] = vtx_read_slot_valid[k] && vtx_read_slot_bank[k] == bank_t'(b);
      end
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (grant[l+1] && lane_cand_bank[l] == bank_t'(b)) begin
          issue_valid[b] = 1'b1;
          issue_addr[b] = lane_cand_addr[l];
          issue_op[b] = lane_cand_op[l];
          issue_pos[b] = lane_cand_pos[l];
          issue_wdata[b] = lane_cand_wdata[l];
        end
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    sar_graph_bank u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .clear(ctrl.clear),
        .weights(active_weights_q),
        .issue_valid(issue_valid[b]),
        .issue_vertex(issue_vertex[b]),
        .issue_addr(issue_addr[b]),
        .issue_op(issue_op[b]),
        .issue_pos(issue_pos[b]),
        .issue_wdata(issue_wdata[b]),
        .read_expand(vtx_read_expand),
        .read_slot_hit(read_slot_hit[b]),
        .read_slot_pos(vtx_read_slot_pos),
        .read_slot_class(vtx_read_slot_class),
        .slot_state(bank_slot_state[b]),
        .lane_state(bank_lane_state[b]),
        .reserved(bank_reserved[b]),
        .write_busy(write_busy[b]),
        .active(bank_active[b])
    );
  end

  assign ctrl.graph_idle = !vtx_busy && lane_busy == '0 && bank_active == '0 && write_busy == '0;

endmodule
