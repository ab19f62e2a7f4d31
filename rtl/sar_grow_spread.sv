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

    output logic busy
);

  localparam int unsigned FoundDepth = 4;
  localparam int unsigned FoundPtrWidth = $clog2(FoundDepth);
  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned PickWidth = $clog2(IncidentSlots);

  typedef logic [IncidentSlots-1:0] slot_mask_t;
  typedef logic [PickWidth-1:0] pick_t;

  typedef struct packed {
    slot_mask_t fresh;
    insert_t [IncidentSlots-1:0] edges;
  } found_t;

  found_t found_q[FoundDepth];
  found_t found_in;
  logic [FoundPtrWidth-1:0] found_rd_q;
  logic [FoundPtrWidth-1:0] found_wr_q;
  logic [FoundPtrWidth:0] found_count_q;
  logic [FoundPtrWidth:0] credit_q;

  found_t head;
  slot_mask_t taken_q;
  slot_mask_t left[Lanes+1];
  logic [Lanes-1:0] pick_valid;
  pick_t pick_index[Lanes];
  logic [LaneWidth-1:0] rotate_q;
  logic [LaneWidth-1:0] pick_lane[Lanes];
  logic [LaneWidth:0] pick_count;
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

  always_ff @(posedge clk) begin
    if (rsp_valid && !drop) begin
      found_q[found_wr_q] <= found_in;
    end
  end

  // up to one edge per lane and cycle, lanes taken in turn
  assign head_present = found_count_q != '0;
  assign head = found_q[found_rd_q];

  always_comb begin
    left[0] = head_present ? head.fresh & ~taken_q : '0;
    for (int k = 0; k < Lanes; k++) begin
      pick_valid[k] = left[k] != '0;
      pick_index[k] = '0;
      for (int i = IncidentSlots - 1; i >= 0; i--) begin
        if (left[k][i]) begin
          pick_index[k] = pick_t'(i);
        end
      end
      left[k+1] = left[k];
      if (pick_valid[k]) begin
        left[k+1][pick_index[k]] = 1'b0;
      end
      pick_lane[k] = rotate_q + LaneWidth'(k);
    end
  end

  always_comb begin
    all_ready  = 1'b1;
    pick_count = '0;
    for (int k = 0; k < Lanes; k++) begin
      if (pick_valid[k]) begin
        all_ready  = all_ready && insert_ready[pick_lane[k]];
        pick_count = pick_count + 1'b1;
      end
    end
  end

  assign accept = pick_valid != '0 && all_ready && !drop;
  assign pop = head_present && !drop && (left[0] == '0 || (accept && left[Lanes] == '0));

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      insert_valid[l] = 1'b0;
      insert_data[l]  = head.edges[0];
    end
    for (int k = 0; k < Lanes; k++) begin
      if (pick_valid[k] && accept) begin
        insert_valid[pick_lane[k]] = 1'b1;
        insert_data[pick_lane[k]]  = head.edges[pick_index[k]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      found_rd_q <= '0;
      found_wr_q <= '0;
      found_count_q <= '0;
      credit_q <= '0;
      taken_q <= '0;
      rotate_q <= '0;
    end else begin
      if (rsp_valid) begin
        found_wr_q <= found_wr_q + 1'b1;
      end
      if (pop) begin
        found_rd_q <= found_rd_q + 1'b1;
      end
      found_count_q <= found_count_q + (FoundPtrWidth + 1)'(rsp_valid) - (FoundPtrWidth + 1)'(pop);
      credit_q <= credit_q + (FoundPtrWidth + 1)'(query_fire) - (FoundPtrWidth + 1)'(pop);

      if (pop) begin
        taken_q <= '0;
      end else if (accept) begin
        taken_q <= ~left[Lanes] & head.fresh;
      end
      if (accept) begin
        rotate_q <= rotate_q + LaneWidth'(pick_count);
      end
    end
  end

  assign query_room = credit_q != (FoundPtrWidth + 1)'(FoundDepth) && !drop;
  assign busy = credit_q != '0;

endmodule
