module sar_peel_ctx_chk
  import sar_pkg::*;
#(
    parameter int unsigned Depth = StackDepth,
    parameter int unsigned RobDepth = 8,
    parameter int unsigned QueryDepth = 4,
    parameter int unsigned EmitDepth = 4,
    localparam int unsigned BufferDepth = 2,
    localparam int unsigned IndexWidth = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic idle,
    input logic searching,
    input logic fail,

    input logic uf_req_valid,
    input logic uf_req_ready,
    input uf_op_e uf_req_op,
    input vertex_t uf_req_a,
    input tag_t uf_req_tag,
    input peel_update_t uf_req_peel,
    input logic uf_rsp_peel,
    input logic rsp_slot_valid,
    input logic rsp_slot_done,

    input logic   query_valid,
    input logic   query_ready,
    input coord_t query_vertex,
    input logic   edges_valid,

    input logic emit_valid,
    input logic emit_ready,
    input edge_ref_t emit_edge,
    input logic emit_push,

    input logic [IndexWidth-1:0] push_ptr,
    input logic [IndexWidth-1:0] visit_ptr,
    input logic [$clog2(BufferDepth):0] qbuf_count,
    input logic qbuf_push,
    input logic [$clog2(QueryDepth):0] q_count,
    input logic [$clog2(QueryDepth):0] q_waiting,
    input logic fill_shadow_match,
    input logic [$clog2(RobDepth):0] rob_count,
    input logic [$clog2(EmitDepth):0] emit_count,
    input logic head_bypass,
    input logic head_at_fill,
    input logic cand_valid,
    input logic cand_load,
    input logic issue,
    input logic allocate,
    input logic rob_full,

    input logic link_missing,
    input logic walk_end,
    input logic seed_odd
);

  localparam int unsigned BufferCountWidth = $clog2(BufferDepth) + 1;
  localparam int unsigned QueryCountWidth = $clog2(QueryDepth) + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // handshakes hold until taken
  a_lane_stable :
  assert property (uf_req_valid && !uf_req_ready |=> uf_req_valid && $stable(
      {uf_req_op, uf_req_a, uf_req_tag, uf_req_peel}
  ))
  else $error("root-table request changed before it was taken");

  a_lane_ops :
  assert property (uf_req_valid |-> uf_req_op inside {UF_FIND, UF_CLAIM, UF_PEEL} &&
      !uf_req_peel.toggle_residual)
  else $error("root-table request %s is not a peel operation", uf_req_op.name());

  a_query_stable :
  assert property (query_valid && !query_ready |=> query_valid && $stable(query_vertex))
  else $error("incident-edge query changed before it was taken");

  a_emit_stable :
  assert property (emit_valid && !emit_ready |=> emit_valid && $stable(emit_edge))
  else $error("correction edge changed before it was taken");

  // responses only for requests in flight
  a_query_response :
  assert property (edges_valid && !idle |-> q_waiting != '0)
  else $error("incident edges arrived with no query in flight");

  a_reach_response :
  assert property (uf_rsp_peel |-> rsp_slot_valid && !rsp_slot_done)
  else $error("reach response for a free or finished reorder entry");

  // queue and stack bounds
  a_query_queue :
  assert property (q_count <= ($clog2(QueryDepth) + 1)'(QueryDepth) && q_waiting <= q_count)
  else $error("response queue holds %0d entries, %0d waiting", q_count, q_waiting);

  a_query_buffer :
  assert property (qbuf_count <= BufferCountWidth'(BufferDepth) &&
      !(qbuf_push && qbuf_count == BufferCountWidth'(BufferDepth)))
  else $error("query buffer overflow");

  a_query_total :
  assert property (q_count + QueryCountWidth'(qbuf_count) <= QueryCountWidth'(QueryDepth))
  else $error("%0d queries held for a response queue of %0d", q_count + qbuf_count, QueryDepth);

  a_fill_tree :
  assert property (q_waiting != '0 |-> fill_shadow_match)
  else $error("tree edge register differs from the entry at the fill pointer");

  a_rob_bound :
  assert property (rob_count <= ($clog2(RobDepth) + 1)'(RobDepth) && !(allocate && rob_full))
  else $error("reorder buffer overflow");

  a_emit_bound :
  assert property (!(emit_push && emit_count == ($clog2(EmitDepth) + 1)'(EmitDepth)))
  else $error("correction queue overflow");

  a_stack_bound :
  assert property (push_ptr <= IndexWidth'(Depth) && visit_ptr <= push_ptr)
  else $error("stack pointers out of order, push %0d visit %0d", push_ptr, visit_ptr);

  a_stack_empty_when_idle :
  assert property (searching |-> push_ptr != '0)
  else $error("search running on an empty stack");

  // a response goes straight to the candidate only for the head entry
  a_bypass_head :
  assert property (head_bypass |-> head_at_fill)
  else $error("response taken past the head of the response queue");

  // the candidate is loaded only when it leaves or is empty
  a_candidate_held :
  assert property (cand_valid && !issue |-> !cand_load)
  else $error("reach candidate overwritten before it was issued");

  a_issue_candidate :
  assert property (issue |-> cand_valid)
  else $error("reach request issued without a candidate");

  // a seed left odd must have a boundary link
  a_link_present :
  assert property (!link_missing)
  else $error("cluster with odd defect count and no boundary link");

  a_seed_even :
  assert property (walk_end |-> !seed_odd)
  else $error("seed left odd after the peel");

  a_fail_pulse :
  assert property (fail |=> !fail)
  else $error("fail held for more than one cycle");
endmodule
