// edge-state access; EDGE_UNFREEZE clears frozen atomically and returns the state before it
interface sar_edge_if #(
    parameter int unsigned PORTS = sar_pkg::Lanes
);
  import sar_pkg::*;

  logic [PORTS-1:0] req_valid;
  logic [PORTS-1:0] req_ready;
  edge_op_e req_op[PORTS];
  edge_ref_t req_edge[PORTS];
  edge_state_t req_wdata[PORTS];
  tag_t req_tag[PORTS];

  logic [PORTS-1:0] rsp_valid;
  tag_t rsp_tag[PORTS];
  edge_state_t rsp_rdata[PORTS];

  modport client(output req_valid, req_op, req_edge, req_wdata, req_tag, input req_ready, rsp_valid, rsp_tag, rsp_rdata);

  modport server(input req_valid, req_op, req_edge, req_wdata, req_tag, output req_ready, rsp_valid, rsp_tag, rsp_rdata);

  modport monitor(input req_valid, req_op, req_edge, req_wdata, req_tag, req_ready, rsp_valid, rsp_tag, rsp_rdata);
endinterface
