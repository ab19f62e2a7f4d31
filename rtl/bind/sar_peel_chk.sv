module sar_peel_chk
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic clear,
    input logic peel_start,
    input logic peel_done,
    input logic peel_idle,

    input logic [DefectCountWidth-1:0] seed_count,
    input logic seed_req,
    input logic [DefectCountWidth-2:0] seed_index,

    input logic   vtx_req_valid,
    input logic   vtx_req_ready,
    input coord_t vtx_req_vertex,
    input logic   vtx_req_expand,
    input tag_t   vtx_req_tag,

    input logic [Contexts-1:0] ctx_turn_done,
    input logic corr_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_seed_in_range :
  assert property (seed_req |-> DefectCountWidth'(seed_index) < seed_count)
  else $error("seed read at %0d past the count %0d", seed_index, seed_count);

  a_query_stable :
  assert property (vtx_req_valid && !vtx_req_ready && !abort && !clear |=> vtx_req_valid && $stable(
      {vtx_req_vertex, vtx_req_tag}
  ))
  else $error("incident-edge request changed before it was taken");

  a_query_read_only :
  assert property (vtx_req_valid |-> !vtx_req_expand)
  else $error("peel query with expand set");

  a_one_turn :
  assert property ($onehot0(ctx_turn_done))
  else $error("two claims resolved in one cycle");

  a_done_pulse :
  assert property (peel_done |=> !peel_done)
  else $error("peel_done held for more than one cycle");

  a_done_idle :
  assert property (peel_done |-> peel_idle && !corr_valid)
  else $error("peel_done while work is in flight");

  a_abort_idle :
  assert property (abort |-> ##[0:16] peel_idle)
  else $error("not idle 16 cycles after abort");

  a_clear_idle :
  assert property (clear && !peel_start |=> peel_idle)
  else $error("not idle after clear");
endmodule
