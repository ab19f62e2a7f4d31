// sar_grow with its interfaces brought out as plain ports
module sar_grow_ports
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  phase_e phase,
    input  logic   open,
    input  logic   grow_start,
    input  logic   abort,
    input  logic   clear,
    input  logic   top_open,
    input  round_t last_round,
    output logic   seed_idle,
    output logic   grow_done,
    output logic   grow_idle,
    output logic   fail_edge,

    input  logic   defect_valid,
    input  coord_t defect_vertex,
    output logic   defect_ready,

    output logic vtx_req_valid,
    output coord_t vtx_req_vertex,
    output logic vtx_req_expand,
    output tag_t vtx_req_tag,
    input logic vtx_req_ready,
    input logic vtx_rsp_valid,
    input tag_t vtx_rsp_tag,
    input incident_t vtx_rsp_edges[IncidentSlots],

    output logic [Lanes-1:0] edge_req_valid,
    output edge_op_e edge_req_op[Lanes],
    output edge_ref_t edge_req_edge[Lanes],
    output edge_state_t edge_req_wdata[Lanes],
    output tag_t edge_req_tag[Lanes],
    input logic [Lanes-1:0] edge_req_ready,
    input logic [Lanes-1:0] edge_rsp_valid,
    input tag_t edge_rsp_tag[Lanes],
    input edge_state_t edge_rsp_rdata[Lanes],

    output logic [Lanes-1:0] uf_req_valid,
    output uf_op_e uf_req_op[Lanes],
    output vertex_t uf_req_a[Lanes],
    output vertex_t uf_req_b[Lanes],
    output tag_t uf_req_tag[Lanes],
    output peel_update_t uf_req_peel[Lanes],
    input logic [Lanes-1:0] uf_req_ready,
    input logic [Lanes-1:0] uf_rsp_valid,
    input tag_t uf_rsp_tag[Lanes],
    input uf_rsp_t uf_rsp[Lanes]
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

  sar_ctrl_if ctrl ();
  sar_defect_if defects ();
  sar_vtx_if vtx ();
  sar_edge_if #(.PORTS(Lanes)) edges ();
  sar_uf_if #(.LANES(Lanes)) uf ();

  assign ctrl.phase = phase;
  assign ctrl.open = open;
  assign ctrl.grow_start = grow_start;
  assign ctrl.abort = abort;
  assign ctrl.clear = clear;
  assign ctrl.top_open = top_open;
  assign ctrl.last_round = last_round;
  assign seed_idle = ctrl.seed_idle;
  assign grow_done = ctrl.grow_done;
  assign grow_idle = ctrl.grow_idle;
  assign fail_edge = ctrl.fail_edge;

  assign defects.valid = defect_valid;
  assign defects.vertex = defect_vertex;
  assign defect_ready = defects.ready;

  assign vtx_req_valid = vtx.req_valid;
  assign vtx_req_vertex = vtx.req_vertex;
  assign vtx_req_expand = vtx.req_expand;
  assign vtx_req_tag = vtx.req_tag;
  assign vtx.req_ready = vtx_req_ready;
  assign vtx.rsp_valid = vtx_rsp_valid;
  assign vtx.rsp_tag = vtx_rsp_tag;
  assign vtx.rsp_edges = vtx_rsp_edges;

  assign edge_req_valid = edges.req_valid;
  assign edges.req_ready = edge_req_ready;
  assign edges.rsp_valid = edge_rsp_valid;
  assign uf_req_valid = uf.req_valid;
  assign uf.req_ready = uf_req_ready;
  assign uf.rsp_valid = uf_rsp_valid;

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    assign edge_req_op[i] = edges.req_op[i];
    assign edge_req_edge[i] = edges.req_edge[i];
    assign edge_req_wdata[i] = edges.req_wdata[i];
    assign edge_req_tag[i] = edges.req_tag[i];
    assign edges.rsp_tag[i] = edge_rsp_tag[i];
    assign edges.rsp_rdata[i] = edge_rsp_rdata[i];

    assign uf_req_op[i] = uf.req_op[i];
    assign uf_req_a[i] = uf.req_a[i];
    assign uf_req_b[i] = uf.req_b[i];
    assign uf_req_tag[i] = uf.req_tag[i];
    assign uf_req_peel[i] = uf.req_peel[i];
    assign uf.rsp_tag[i] = uf_rsp_tag[i];
    assign uf.rsp[i] = uf_rsp[i];
  end

  sar_grow u_grow (
      .clk(clk),
      .rst_n(reset_n),
      .ctrl(ctrl.grow),
      .defects(defects.sink),
      .vtx(vtx.client),
      .edges(edges.client),
      .uf(uf.client)
  );
endmodule
