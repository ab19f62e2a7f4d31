module sar_peel_ctx_chk
  import sar_pkg::*;
#(
    parameter int unsigned Depth = StackDepth,
    parameter int unsigned RobDepth = 8,
    parameter int unsigned EmitDepth = 4,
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

    input logic edges_valid,
    input logic fill,

    input logic emit_valid,
    input logic emit_ready,
    input edge_ref_t emit_edge,
    input logic emit_push,

    input logic [IndexWidth-1:0] push_ptr,
    input logic [IndexWidth-1:0] visit_ptr,
    input logic [$clog2(RobDepth):0] rob_count,
    input logic [$clog2(EmitDepth):0] emit_count,
    input logic cand_valid,
    input logic cand_load,
    input logic issue,
    input logic allocate,
    input logic rob_full,

    input logic link_missing,
    input logic walk_end,
    input logic seed_odd
);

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

  a_emit_stable :
  assert property (emit_valid && !emit_ready |=> emit_valid && $stable(emit_edge))
  else $error("correction edge changed before it was taken");

  // responses only for requests in flight
  a_query_response :
  assert property (edges_valid && !idle |-> fill)
  else $error("incident edges arrived with no query in flight");

  a_reach_response :
  assert property (uf_rsp_peel |-> rsp_slot_valid && !rsp_slot_done)
  else $error("reach response for a free or finished reorder entry");

  // queue and stack bounds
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
