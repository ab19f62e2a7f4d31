module sar_graph_vtx
  import sar_pkg::*;
  import sar_graph_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   flush,
    input logic   top_open,
    input round_t last_round,

    input  logic   req_valid,
    output logic   req_ready,
    input  logic   req_source,
    input  coord_t req_vertex,
    input  logic   req_expand,
    input  tag_t   req_tag,

    output logic cand_valid,
    output bank_mask_t cand_need,
    output bank_addr_t cand_addr[Banks],
    output logic cand_expand,
    output logic [IncidentSlots-1:0] cand_slot_valid,
    output bank_t cand_slot_bank[IncidentSlots],
    output pos_t cand_slot_pos[IncidentSlots],
    output edge_class_t cand_slot_class[IncidentSlots],
    input logic grant,

    input edge_state_t bank_slot_state[Banks][IncidentSlots],

    output logic rsp_valid,
    output logic rsp_source,
    output tag_t rsp_tag,
    output incident_t rsp_edges[IncidentSlots],

    output logic busy
);

  logic advance;

  // request
  logic req_valid_q;
  logic req_source_q;
  coord_t req_vertex_q;
  logic req_expand_q;
  tag_t req_tag_q;

  // incident edges
  logic edges_valid_q;
  logic edges_source_q;
  coord_t edges_vertex_q;
  logic edges_expand_q;
  tag_t edges_tag_q;
  logic [IncidentSlots-1:0] edges_exist_q;
  edge_ref_t edges_ref_q[IncidentSlots];

  // candidate
  logic cand_source_q;
  tag_t cand_tag_q;
  incident_t cand_slot_q[IncidentSlots];

  incident_t slot_meta[IncidentSlots];
  store_loc_t slot_loc[IncidentSlots];
  bank_mask_t slot_need;
  bank_addr_t slot_addr[Banks];

  // data stage
  logic data_valid_q;
  logic data_source_q;
  tag_t data_tag_q;
  incident_t data_slot_q[IncidentSlots];
  incident_t data_result[IncidentSlots];

  assign advance   = !cand_valid || grant;
  assign req_ready = advance && !flush;

  // request
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      req_valid_q <= 1'b0;
    end else if (advance) begin
      req_valid_q <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && req_valid) begin
      req_source_q <= req_source;
      req_vertex_q <= req_vertex;
      req_expand_q <= req_expand;
      req_tag_q <= req_tag;
    end
  end

  // incident edges
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      edges_valid_q <= 1'b0;
    end else if (advance) begin
      edges_valid_q <= req_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && req_valid_q) begin
      edges_source_q <= req_source_q;
      edges_vertex_q <= req_vertex_q;
      edges_expand_q <= req_expand_q;
      edges_tag_q <= req_tag_q;
      edges_exist_q <= incident_valid(req_vertex_q, last_round, top_open);
      for (int unsigned k = 0; k < IncidentSlots; k++) begin
        edges_ref_q[k] <= incident_edge(req_vertex_q, k);
      end
    end
  end

  // endpoints, class and place of each edge
  always_comb begin
    coord_t lower;
    coord_t upper;
    logic   boundary;

    slot_need = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      slot_addr[b] = '0;
    end

    for (int unsigned k = 0; k < IncidentSlots; k++) begin
      lower = edge_lower(edges_ref_q[k]);
      upper = edge_upper(edges_ref_q[k], last_round, top_open, boundary);
      slot_loc[k] = store_loc(edges_ref_q[k]);

      slot_meta[k] = '0;
      if (edges_exist_q[k]) begin
        slot_meta[k].valid = 1'b1;
        slot_meta[k].edge_ref = edges_ref_q[k];
        slot_meta[k].edge_class = edge_class(edges_ref_q[k]);
        if (lower != edges_vertex_q) begin
          slot_meta[k].other = lower;
        end else if (boundary) begin
          slot_meta[k].other = BoundaryCoord;
          slot_meta[k].other_boundary = 1'b1;
        end else begin
          slot_meta[k].other = upper;
        end

        slot_need[slot_loc[k].bank] = 1'b1;
        slot_addr[slot_loc[k].bank] = slot_addr[slot_loc[k].bank] | slot_loc[k].addr;
      end
    end
  end

  // candidate
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cand_valid <= 1'b0;
    end else if (advance) begin
      cand_valid <= edges_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && edges_valid_q) begin
      cand_source_q <= edges_source_q;
      cand_tag_q <= edges_tag_q;
      cand_expand <= edges_expand_q;
      cand_need <= slot_need;
      cand_addr <= slot_addr;
      cand_slot_q <= slot_meta;
      for (int unsigned k = 0; k < IncidentSlots; k++) begin
        cand_slot_valid[k] <= edges_exist_q[k];
        cand_slot_bank[k]  <= slot_loc[k].bank;
        cand_slot_pos[k]   <= slot_loc[k].pos;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < IncidentSlots; k++) begin
      cand_slot_class[k] = cand_slot_q[k].edge_class;
    end
  end

  // data stage
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= cand_valid && grant;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid && grant) begin
      data_source_q <= cand_source_q;
      data_tag_q <= cand_tag_q;
      data_slot_q <= cand_slot_q;
    end
  end

  // states from the banks, each slot from the one bank that holds it
  always_comb begin
    for (int unsigned k = 0; k < IncidentSlots; k++) begin
      data_result[k] = data_slot_q[k];
      for (int unsigned b = 0; b < Banks; b++) begin
        data_result[k].state = data_result[k].state | bank_slot_state[b][k];
      end
    end
  end

  // response
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= data_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      rsp_source <= data_source_q;
      rsp_tag <= data_tag_q;
      rsp_edges <= data_result;
    end
  end

  assign busy = req_valid_q || edges_valid_q || cand_valid || data_valid_q || rsp_valid;

endmodule
