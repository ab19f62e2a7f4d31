// sar_grow_lane with a reset in the first cycle of a sequential proof
module sar_grow_lane_ports
  import sar_pkg::*;
  import sar_grow_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         drop,
    input  logic                         top_open,
    input  round_t                       last_round,
    input  weight_t                      base,
    input  logic                         take,
    input  mode_e                        mode,
    input  list_mask_t                   take_lists,
    input  logic                         insert_valid,
    output logic                         insert_ready,
    input  insert_t                      insert_data,
    output logic                         query_valid,
    input  logic                         query_ready,
    output coord_t                       query_vertex,
    output logic                         uf_req_valid,
    input  logic                         uf_req_ready,
    output uf_op_e                       uf_req_op,
    output vertex_t                      uf_req_a,
    output vertex_t                      uf_req_b,
    output tag_t                         uf_req_tag,
    input  logic                         uf_rsp_valid,
    input  tag_t                         uf_rsp_tag,
    input  uf_rsp_t                      uf_rsp,
    output logic                         edge_req_valid,
    input  logic                         edge_req_ready,
    output edge_op_e                     edge_req_op,
    output edge_ref_t                    edge_req_edge,
    output edge_state_t                  edge_req_wdata,
    output tag_t                         edge_req_tag,
    input  logic                         edge_rsp_valid,
    input  tag_t                         edge_rsp_tag,
    input  edge_state_t                  edge_rsp_rdata,
    output logic                         busy,
    output logic        [   Buckets-1:0] bucket_filled,
    output logic signed [DeltaWidth-1:0] active_delta,
    output logic                         reopen,
    output logic                         overflow
);

  logic reset_n;

  // a sequential proof starts in reset
`ifdef RESET_FIRST
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign reset_n = rst_n && started_q;
`else
  assign reset_n = rst_n;
`endif

  sar_grow_lane u_lane (
      .clk(clk),
      .rst_n(reset_n),
      .clear(clear),
      .drop(drop),
      .top_open(top_open),
      .last_round(last_round),
      .base(base),
      .take(take),
      .mode(mode),
      .take_lists(take_lists),
      .insert_valid(insert_valid),
      .insert_ready(insert_ready),
      .insert_data(insert_data),
      .query_valid(query_valid),
      .query_ready(query_ready),
      .query_vertex(query_vertex),
      .uf_req_valid(uf_req_valid),
      .uf_req_ready(uf_req_ready),
      .uf_req_op(uf_req_op),
      .uf_req_a(uf_req_a),
      .uf_req_b(uf_req_b),
      .uf_req_tag(uf_req_tag),
      .uf_rsp_valid(uf_rsp_valid),
      .uf_rsp_tag(uf_rsp_tag),
      .uf_rsp(uf_rsp),
      .edge_req_valid(edge_req_valid),
      .edge_req_ready(edge_req_ready),
      .edge_req_op(edge_req_op),
      .edge_req_edge(edge_req_edge),
      .edge_req_wdata(edge_req_wdata),
      .edge_req_tag(edge_req_tag),
      .edge_rsp_valid(edge_rsp_valid),
      .edge_rsp_tag(edge_rsp_tag),
      .edge_rsp_rdata(edge_rsp_rdata),
      .busy(busy),
      .bucket_filled(bucket_filled),
      .active_delta(active_delta),
      .reopen(reopen),
      .overflow(overflow)
  );
endmodule
