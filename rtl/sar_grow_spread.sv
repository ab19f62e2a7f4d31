module sar_grow_spread
  import sar_pkg::*;
  import sar_grow_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic drop,

    input  logic query_fire,
    output logic query_room,

    input logic      rsp_valid,
    input incident_t rsp_edges[IncidentSlots],

    output logic    [Lanes-1:0] insert_valid,
    input  logic    [Lanes-1:0] insert_ready,
    output insert_t             insert_data [Lanes],
    input  logic    [Lanes-1:0] lane_room,

    output logic overflow,
    output logic busy
);

  localparam int unsigned FoundDepth = 4;
  localparam int unsigned FoundPtrWidth = $clog2(FoundDepth);
  localparam int unsigned RestDepth = FoundDepth - 1;
  localparam int unsigned RestPtrWidth = $clog2(RestDepth);
  localparam int unsigned RestCountWidth = $clog2(RestDepth + 1);
  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned PickWidth = $clog2(IncidentSlots);
  localparam int unsigned RankWidth = $clog2(IncidentSlots + 1);

  typedef logic [IncidentSlots-1:0] slot_mask_t;
  typedef logic [PickWidth-1:0] pick_t;
  typedef logic [RankWidth-1:0] rank_t;

  typedef struct packed {
    slot_mask_t fresh;
    insert_t [IncidentSlots-1:0] edges;
  } found_t;

  found_t found_q[RestDepth];
  found_t found_in;
  logic [RestPtrWidth-1:0] found_rd_q;
  logic [RestPtrWidth-1:0] found_wr_q;
  logic [RestCountWidth-1:0] found_count_q;
  logic [FoundPtrWidth:0] credit_q;
  logic found_push;
  logic found_pop;

  found_t head_q;
  logic head_valid_q;
  logic head_load;
  found_t head_next;
  rank_t rank_q[IncidentSlots];
  rank_t rank_next[IncidentSlots];
  rank_t left_q;
  rank_t left_next;
  rank_t base_q;
  pick_t pick_index[Lanes];
  logic [LaneWidth-1:0] rotate_q;
  logic [LaneWidth-1:0] lane_offset[Lanes];
  logic [Lanes-1:0] ahead_one;
  logic [Lanes-1:0] ahead_two;
  logic [Lanes-1:0] ahead_three;
  logic [LaneWidth-1:0] lane_rank[Lanes];
  logic [Lanes-1:0] lane_take;
  logic [Lanes:1] room_at_least;
  logic left_fits;
  rank_t room_count;
  logic [LaneWidth-1:0] pick_count;
  logic all_ready;
  logic head_present;
  logic accept;
  logic pop;

  // keep only the edges this query found fresh or frozen
  always_comb begin
    for (int i = 0; i < IncidentSlots; i++) begin
      found_in.fresh[i] = rsp_edges[i].valid && (!rsp_edges[i].state.stored ||
                                                  rsp_edges[i].state.frozen);
      found_in.edges[i] = '{
          edge_ref: rsp_edges[i].edge_ref,
          remaining: rsp_edges[i].state.remaining
      };
    end
  end

  // The head entry sits in its own register ahead of the queue, so that the lane picks start
  // from a register and not from a read of the queue.
  assign head_present = head_valid_q;
  assign head_load = !head_valid_q || pop;
  assign found_pop = head_load && found_count_q != '0;
  assign found_push = rsp_valid && !drop && !(head_load && found_count_q == '0);

  assign head_next = found_count_q != '0 ? found_q[found_rd_q] : found_in;

  // Each fresh edge is ranked by the count of fresh edges below it as the head loads, so that the
  // picks compare registered ranks and no count chain lies ahead of the lane handshakes.
  always_comb begin
    rank_t seen;
    seen = '0;
    for (int i = 0; i < IncidentSlots; i++) begin
      rank_next[i] = seen;
      seen = seen + rank_t'(head_next.fresh[i]);
    end
    left_next = (found_count_q != '0 || rsp_valid) ? seen : '0;
  end

  always_ff @(posedge clk) begin
    if (found_push) begin
      found_q[found_wr_q] <= found_in;
    end
    if (head_load && (found_pop || rsp_valid)) begin
      head_q <= head_next;
      rank_q <= rank_next;
    end
  end

  // Up to one edge per lane and cycle, lanes taken in turn from rotate_q. A lane whose free
  // entries are all claimed is passed over, so that the store fills up whole before an edge finds
  // no entry. The lanes with room ahead of each lane are counted as thresholds and not summed,
  // because the count decides accept and pop, which fan out to the queue. An accepted cycle hands
  // out the next room_count ranks from base_q, and left_q counts the edges still to go.
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_offset[l] = LaneWidth'(l) - rotate_q;
    end
    for (int l = 0; l < Lanes; l++) begin
      logic [Lanes-1:0] ahead;
      for (int m = 0; m < Lanes; m++) begin
        ahead[m] = lane_room[m] && lane_offset[m] < lane_offset[l];
      end
      ahead_one[l] = ahead != '0;
      ahead_two[l] = 1'b0;
      for (int m = 0; m < Lanes; m++) begin
        for (int n = m + 1; n < Lanes; n++) begin
          if (ahead[m] && ahead[n]) begin
            ahead_two[l] = 1'b1;
          end
        end
      end
      ahead_three[l] = (ahead | (Lanes'(1) << l)) == '1;
      lane_rank[l] = {ahead_two[l], ahead_one[l] ^ ahead_two[l] ^ ahead_three[l]};
      lane_take[l] = lane_room[l] && (left_q > rank_t'(3) ||
          (left_q == rank_t'(3) && !ahead_three[l]) || (left_q == rank_t'(2) && !ahead_two[l]) ||
          (left_q == rank_t'(1) && !ahead_one[l]));
    end

    room_count = '0;
    for (int l = 0; l < Lanes; l++) begin
      room_count = room_count + rank_t'(lane_room[l]);
    end
    room_at_least[1] = lane_room != '0;
    room_at_least[2] = 1'b0;
    room_at_least[3] = 1'b0;
    room_at_least[4] = lane_room == '1;
    for (int l = 0; l < Lanes; l++) begin
      for (int m = l + 1; m < Lanes; m++) begin
        if (lane_room[l] && lane_room[m]) begin
          room_at_least[2] = 1'b1;
        end
      end
      if ((lane_room | (Lanes'(1) << l)) == '1) begin
        room_at_least[3] = 1'b1;
      end
    end
    left_fits = 1'b0;
    for (int k = 1; k <= Lanes; k++) begin
      if (left_q == rank_t'(k) && room_at_least[k]) begin
        left_fits = 1'b1;
      end
    end

    for (int k = 0; k < Lanes; k++) begin
      pick_index[k] = '0;
      for (int i = 0; i < IncidentSlots; i++) begin
        if (head_q.fresh[i] && rank_q[i] == base_q + rank_t'(k)) begin
          pick_index[k] = pick_index[k] | pick_t'(i);
        end
      end
    end
  end

  // rotate_q moves past the last lane that takes an edge
  always_comb begin
    all_ready  = 1'b1;
    pick_count = '0;
    for (int p = 0; p < Lanes; p++) begin
      logic reached;
      reached = 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        reached = reached || (lane_take[l] && lane_offset[l] >= LaneWidth'(p));
      end
      pick_count = pick_count + LaneWidth'(reached);
    end
    for (int l = 0; l < Lanes; l++) begin
      all_ready = all_ready && (!lane_take[l] || insert_ready[l]);
    end
  end

  assign accept = lane_take != '0 && all_ready && !drop;
  assign pop = head_present && !drop && (left_q == '0 || (accept && left_fits));

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      insert_valid[l] = lane_take[l] && accept;
      insert_data[l]  = head_q.edges[pick_index[lane_rank[l]]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      found_rd_q <= '0;
      found_wr_q <= '0;
      found_count_q <= '0;
      head_valid_q <= 1'b0;
      credit_q <= '0;
      left_q <= '0;
      base_q <= '0;
      rotate_q <= '0;
    end else begin
      if (found_push) begin
        found_wr_q <= (32'(found_wr_q) == RestDepth - 1) ? '0 : found_wr_q + 1'b1;
      end
      if (found_pop) begin
        found_rd_q <= (32'(found_rd_q) == RestDepth - 1) ? '0 : found_rd_q + 1'b1;
      end
      found_count_q <= found_count_q + RestCountWidth'(found_push) - RestCountWidth'(found_pop);
      if (head_load) begin
        head_valid_q <= found_count_q != '0 || rsp_valid;
      end
      credit_q <= credit_q + (FoundPtrWidth + 1)'(query_fire) - (FoundPtrWidth + 1)'(pop);

      if (head_load) begin
        left_q <= left_next;
        base_q <= '0;
      end else if (accept) begin
        left_q <= left_q - room_count;
        base_q <= base_q + room_count;
      end
      if (accept) begin
        rotate_q <= rotate_q + pick_count;
      end
    end
  end

  // an edge is waiting and every free entry of the store is claimed
  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      overflow <= 1'b0;
    end else begin
      overflow <= head_present && left_q != '0 && lane_room == '0;
    end
  end

  assign query_room = credit_q != (FoundPtrWidth + 1)'(FoundDepth) && !drop;
  assign busy = credit_q != '0;

endmodule
