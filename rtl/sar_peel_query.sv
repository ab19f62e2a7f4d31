module sar_peel_query
  import sar_pkg::*;
#(
    parameter int unsigned Depth = StackDepth,
    parameter int unsigned QueryDepth = 4,
    localparam int unsigned BufferDepth = 2,
    localparam int unsigned BufferWidth = $clog2(BufferDepth),
    localparam int unsigned IndexWidth = $clog2(Depth + 1),
    localparam int unsigned QueryWidth = $clog2(QueryDepth)
) (
    input logic   clk,
    input logic   rst_n,
    input logic   flush,
    input logic   searching,
    input coord_t seed,

    input logic visit_pending,
    input coord_t stack_vertex,
    input edge_ref_t stack_tree_edge,
    input logic [IndexWidth-1:0] visit_index,
    input logic visit_bypass,
    input coord_t bypass_vertex,
    input edge_ref_t bypass_tree_edge,
    input logic [IndexWidth-1:0] bypass_index,
    output logic visit_space,

    output logic query_valid,
    input logic query_ready,
    output coord_t query_vertex,
    input logic edges_valid,
    input incident_t edges[IncidentSlots],
    output logic fill,
    output logic [IndexWidth-1:0] fill_index,

    input logic cand_room,
    output logic cand_load,
    output coord_t next_target,
    output edge_ref_t next_edge,
    output logic [IndexWidth-1:0] head_index,

    output logic empty
);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [IncidentSlots-1:0] slot_mask_t;

  typedef struct packed {
    coord_t vertex;
    index_t index;
    edge_ref_t tree_edge;
  } query_t;

  // query buffer
  query_t qbuf[BufferDepth];
  logic [BufferWidth-1:0] qbuf_rd_ptr;
  logic [BufferWidth-1:0] qbuf_wr_ptr;
  logic [BufferWidth:0] qbuf_count;
  logic qbuf_push;
  query_t qbuf_push_data;
  logic query_fire;

  // response queue
  index_t q_index[QueryDepth];
  edge_ref_t q_tree[QueryDepth];
  logic [QueryDepth-1:0] q_filled;
  slot_mask_t q_ops[QueryDepth];
  coord_t q_other[QueryDepth][IncidentSlots];
  edge_ref_t q_edge[QueryDepth][IncidentSlots];
  logic [QueryWidth-1:0] q_alloc_ptr;
  logic [QueryWidth-1:0] q_fill_ptr;
  logic [QueryWidth-1:0] q_head_ptr;
  logic [QueryWidth:0] q_count;
  logic [QueryWidth:0] q_waiting;
  logic [QueryWidth-1:0] fill_next_ptr;
  edge_ref_t fill_tree;
  logic fill_child;
  slot_mask_t fill_ops;

  // head vertex
  logic head_ready;
  logic head_bypass;
  logic head_fresh;
  slot_mask_t rest_mask;
  slot_mask_t head_mask;
  slot_mask_t head_low;
  slot_mask_t fill_low;
  slot_mask_t cur_mask;
  slot_mask_t low_bit;
  slot_mask_t pick_head;
  slot_mask_t pick_fill;
  logic advance;
  logic pop;

  // The space counts registers only, so that query_ready never reaches the stack port.
  assign query_fire = qbuf_count != '0 && query_ready;
  assign visit_space =
      (qbuf_count + (BufferWidth + 1)'(visit_pending)) <
      (BufferWidth + 1)'(BufferDepth) &&
      (q_count + (QueryWidth + 1)'(qbuf_count) + (QueryWidth + 1)'(visit_pending)) <
      (QueryWidth + 1)'(QueryDepth);
  assign empty = qbuf_count == '0 && q_count == '0;

  // query buffer
  assign query_valid = qbuf_count != '0;
  assign query_vertex = qbuf[qbuf_rd_ptr].vertex;
  assign qbuf_push = visit_pending || visit_bypass;

  always_comb begin
    if (visit_pending) begin
      qbuf_push_data = '{vertex: stack_vertex, index: visit_index, tree_edge: stack_tree_edge};
    end else begin
      qbuf_push_data = '{
          vertex: bypass_vertex,
          index: bypass_index,
          tree_edge: bypass_tree_edge
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      qbuf_rd_ptr <= '0;
      qbuf_wr_ptr <= '0;
      qbuf_count  <= '0;
    end else begin
      if (qbuf_push) begin
        qbuf[qbuf_wr_ptr] <= qbuf_push_data;
        qbuf_wr_ptr <= qbuf_wr_ptr + 1'b1;
      end
      if (query_fire) begin
        qbuf_rd_ptr <= qbuf_rd_ptr + 1'b1;
      end
      qbuf_count <= qbuf_count + (BufferWidth + 1)'(qbuf_push) - (BufferWidth + 1)'(query_fire);
    end
  end

  // response into the queue, edges that lead to an unvisited vertex
  assign fill = edges_valid && q_waiting != '0;
  assign fill_index = q_index[q_fill_ptr];

  always_comb begin
    for (int unsigned s = 0; s < IncidentSlots; s++) begin
      fill_ops[s] = edges[s].valid && edges[s].state.grown && !edges[s].other_boundary &&
          edges[s].other != seed && !(fill_child && edges[s].edge_ref == fill_tree);
    end
  end

  // The tree edge of the entry at the fill pointer is kept in a register, because the response
  // compares against it and the queue read would lengthen the path into the candidate.
  assign fill_next_ptr = q_fill_ptr + QueryWidth'(fill);

  always_ff @(posedge clk) begin
    if (query_fire && q_alloc_ptr == fill_next_ptr) begin
      fill_tree  <= qbuf[qbuf_rd_ptr].tree_edge;
      fill_child <= qbuf[qbuf_rd_ptr].index != '0;
    end else begin
      fill_tree  <= q_tree[fill_next_ptr];
      fill_child <= q_index[fill_next_ptr] != '0;
    end
  end

  // head vertex: one reach candidate per cycle, lowest slot first
  // The head target waits one cycle in the candidate register, so that the slot select stays off
  // the path into the reorder buffer and the lane. A response for the head entry goes to the
  // candidate in the cycle it arrives, to avoid adding that cycle to every search step.
  assign head_ready = q_count != '0 && q_filled[q_head_ptr];
  assign head_bypass = !head_ready && fill;
  assign head_index = q_index[q_head_ptr];

  assign head_mask = head_fresh ? q_ops[q_head_ptr] : rest_mask;
  assign head_low = head_mask & (~head_mask + slot_mask_t'(1));
  assign fill_low = fill_ops & (~fill_ops + slot_mask_t'(1));
  assign cur_mask = head_bypass ? fill_ops : head_mask;
  assign low_bit = head_bypass ? fill_low : head_low;

  // select the source on the one-hot picks, not on the wide slot data
  assign pick_head = head_bypass ? '0 : head_low;
  assign pick_fill = head_bypass ? fill_low : '0;

  always_comb begin
    next_target = '0;
    next_edge   = '0;
    for (int unsigned s = 0; s < IncidentSlots; s++) begin
      next_target = next_target | ({$bits(coord_t) {pick_head[s]}} & q_other[q_head_ptr][s]) |
          ({$bits(coord_t) {pick_fill[s]}} & edges[s].other);
      next_edge = next_edge | ({$bits(edge_ref_t) {pick_head[s]}} & q_edge[q_head_ptr][s]) |
          ({$bits(edge_ref_t) {pick_fill[s]}} & edges[s].edge_ref);
    end
  end

  assign advance = searching && (head_ready || head_bypass) && (cur_mask == '0 || cand_room);
  assign pop = advance && ((cur_mask & ~low_bit) == '0);
  assign cand_load = advance && cur_mask != '0;

  // response queue, one entry per query in flight
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      q_alloc_ptr <= '0;
      q_fill_ptr <= '0;
      q_head_ptr <= '0;
      q_count <= '0;
      q_waiting <= '0;
      q_filled <= '0;
      head_fresh <= 1'b1;
    end else begin
      if (query_fire) begin
        q_index[q_alloc_ptr] <= qbuf[qbuf_rd_ptr].index;
        q_tree[q_alloc_ptr] <= qbuf[qbuf_rd_ptr].tree_edge;
        q_alloc_ptr <= q_alloc_ptr + 1'b1;
      end
      if (fill) begin
        q_ops[q_fill_ptr] <= fill_ops;
        for (int unsigned s = 0; s < IncidentSlots; s++) begin
          q_other[q_fill_ptr][s] <= edges[s].other;
          q_edge[q_fill_ptr][s]  <= edges[s].edge_ref;
        end
        q_filled[q_fill_ptr] <= 1'b1;
        q_fill_ptr <= fill_next_ptr;
      end
      if (advance) begin
        rest_mask  <= cur_mask & ~low_bit;
        head_fresh <= pop;
      end
      if (pop) begin
        q_filled[q_head_ptr] <= 1'b0;
        q_head_ptr <= q_head_ptr + 1'b1;
      end
      if (query_fire && !pop) begin
        q_count <= q_count + 1'b1;
      end else if (pop && !query_fire) begin
        q_count <= q_count - 1'b1;
      end
      q_waiting <= q_waiting + (QueryWidth + 1)'(query_fire) - (QueryWidth + 1)'(fill);
    end
  end

endmodule
