module sar_peel_query_chk
  import sar_pkg::*;
#(
    parameter  int unsigned QueryDepth  = 4,
    localparam int unsigned BufferDepth = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic   query_valid,
    input logic   query_ready,
    input coord_t query_vertex,

    input logic [$clog2(BufferDepth):0] qbuf_count,
    input logic qbuf_push,
    input logic [$clog2(QueryDepth):0] q_count,
    input logic [$clog2(QueryDepth):0] q_waiting,
    input logic fill_shadow_match,
    input logic head_bypass,
    input logic head_at_fill
);

  localparam int unsigned BufferCountWidth = $clog2(BufferDepth) + 1;
  localparam int unsigned QueryCountWidth = $clog2(QueryDepth) + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush); a_query_stable :
  assert property (query_valid && !query_ready |=> query_valid && $stable(query_vertex))
  else $error("incident-edge query changed before it was taken");

  // queue bounds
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

  // a response goes straight to the candidate only for the head entry
  a_bypass_head :
  assert property (head_bypass |-> head_at_fill)
  else $error("response taken past the head of the response queue");
endmodule
