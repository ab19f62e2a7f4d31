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
    input logic grant,

    output logic read_expand,
    output logic [IncidentSlots-1:0] read_slot_valid,
    output bank_t read_slot_bank[IncidentSlots],
    output pos_t read_slot_pos[IncidentSlots],
    output edge_class_t read_slot_class[IncidentSlots],

    input edge_state_t bank_slot_state[Banks][IncidentSlots],

    output logic rsp_valid,
    output logic rsp_source,
    output tag_t rsp_tag,
    output incident_t rsp_edges[IncidentSlots],

    output logic busy
);

  typedef struct packed {
    logic   source;
    coord_t vertex;
    logic   expand;
    tag_t   tag;
  } query_t;

  query_t incoming;
  logic take;
  logic advance;

  // request
  logic skid_valid_q;
  query_t skid_q;
  logic req_valid_q;
  query_t req_q;

  // incident edges
  logic edges_valid_q;
  logic edges_source_q;
  coord_t edges_vertex_q;
  logic edges_expand_q;
  tag_t edges_tag_q;
  logic [IncidentSlots-1:0] edges_exist_q;
  edge_ref_t edges_ref_q[IncidentSlots];
  store_loc_t edges_loc_q[IncidentSlots];

  // candidate
  logic cand_source_q;
  tag_t cand_tag_q;
  logic cand_expand_q;
  incident_t cand_slot_q[IncidentSlots];
  logic [IncidentSlots-1:0] cand_slot_valid_q;
  bank_t cand_slot_bank_q[IncidentSlots];
  pos_t cand_slot_pos_q[IncidentSlots];

  incident_t slot_meta[IncidentSlots];
  bank_mask_t slot_bank[IncidentSlots];
  bank_mask_t slot_need;
  bank_addr_t slot_addr[Banks];

  // read stage
  logic read_valid_q;
  logic read_source_q;
  tag_t read_tag_q;
  incident_t read_slot_q[IncidentSlots];

  // data stage
  logic data_valid_q;
  logic data_source_q;
  tag_t data_tag_q;
  incident_t data_slot_q[IncidentSlots];
  incident_t data_result[IncidentSlots];

  assign incoming = '{source: req_source, vertex: req_vertex, expand: req_expand, tag: req_tag};

  // The request is taken whenever the skid register is empty, so that req_ready does not
  // depend on the bank grant. A request that meets a stalled pipeline waits in the skid register.
  assign req_ready = !skid_valid_q && !flush;
  assign take = req_valid && req_ready;
  assign advance = !cand_valid || grant;

  // request
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      skid_valid_q <= 1'b0;
      req_valid_q  <= 1'b0;
    end else if (advance) begin
      skid_valid_q <= 1'b0;
      req_valid_q  <= skid_valid_q || take;
    end else if (take) begin
      skid_valid_q <= req_valid_q;
      req_valid_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !advance && req_valid_q) begin
      skid_q <= incoming;
    end
  end

  always_ff @(posedge clk) begin
    if ((skid_valid_q || take) && (advance || !req_valid_q)) begin
      req_q <= skid_valid_q ? skid_q : incoming;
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
      edges_source_q <= req_q.source;
      edges_vertex_q <= req_q.vertex;
      edges_expand_q <= req_q.expand;
      edges_tag_q <= req_q.tag;
      edges_exist_q <= incident_valid(req_q.vertex, last_round, top_open);
      for (int unsigned k = 0; k < IncidentSlots; k++) begin
        edges_ref_q[k] <= incident_edge(req_q.vertex, k);
        edges_loc_q[k] <= store_loc(incident_edge(req_q.vertex, k));
      end
    end
  end

  // endpoints and class of each edge
  always_comb begin
    coord_t lower;
    coord_t upper;
    logic   boundary;

    for (int unsigned k = 0; k < IncidentSlots; k++) begin
      lower = edge_lower(edges_ref_q[k]);
      upper = edge_upper(edges_ref_q[k], last_round, top_open, boundary);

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
      end
    end
  end

  // bank needs and addresses
  // The slots that fall into one bank share its word, so their addresses are merged by an and-or
  // rather than by writes indexed with the bank, which would chain the nine slots.
  always_comb begin
    for (int unsigned k = 0; k < IncidentSlots; k++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        slot_bank[k][b] = edges_exist_q[k] && edges_loc_q[k].bank == bank_t'(b);
      end
    end

    for (int unsigned b = 0; b < Banks; b++) begin
      slot_need[b] = 1'b0;
      slot_addr[b] = '0;
      for (int unsigned k = 0; k < IncidentSlots; k++) begin
        slot_need[b] = slot_need[b] || slot_bank[k][b];
        slot_addr[b] = slot_addr[b] | (edges_loc_q[k].addr & {BankAddrWidth{slot_bank[k][b]}});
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
      cand_expand_q <= edges_expand_q;
      cand_need <= slot_need;
      cand_addr <= slot_addr;
      cand_slot_q <= slot_meta;
      cand_slot_valid_q <= edges_exist_q;
      for (int unsigned k = 0; k < IncidentSlots; k++) begin
        cand_slot_bank_q[k] <= edges_loc_q[k].bank;
        cand_slot_pos_q[k]  <= edges_loc_q[k].pos;
      end
    end
  end

  // read stage
  // The copy follows the candidate whether or not it is granted, which keeps the grant off its
  // enables.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= cand_valid && grant;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid) begin
      read_source_q <= cand_source_q;
      read_tag_q <= cand_tag_q;
      read_expand <= cand_expand_q;
      read_slot_q <= cand_slot_q;
      read_slot_valid <= cand_slot_valid_q;
      read_slot_bank <= cand_slot_bank_q;
      read_slot_pos <= cand_slot_pos_q;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < IncidentSlots; k++) begin
      read_slot_class[k] = read_slot_q[k].edge_class;
    end
  end

  // data stage
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      data_source_q <= read_source_q;
      data_tag_q <= read_tag_q;
      data_slot_q <= read_slot_q;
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

  assign busy = skid_valid_q || req_valid_q || edges_valid_q || cand_valid || read_valid_q ||
      data_valid_q || rsp_valid;

endmodule
