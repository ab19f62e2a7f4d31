package sar_graph_pkg;
  import sar_pkg::*;

  // column words
  localparam int unsigned StateWidth = $bits(edge_state_t);
  localparam int unsigned WordSlots = 54;
  localparam int unsigned WordWidth = WordSlots * StateWidth;
  localparam int unsigned BankWidth = 2;
  localparam int unsigned BankAddrWidth = 6;
  localparam int unsigned BankDepth = 52;
  localparam int unsigned PosWidth = 6;
  localparam int unsigned RequesterCount = Lanes + 1;

  // the boundary vertex as a coordinate; vertex_index gives BoundaryVertex
  localparam coord_t BoundaryCoord = '{round: 5'd26, row: '0, slot: '0};

  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [Banks-1:0] bank_mask_t;
  typedef logic [WordWidth-1:0] word_t;

  typedef struct packed {
    bank_t bank;
    bank_addr_t addr;
    pos_t pos;
  } store_loc_t;

  // Column x gathers the checks (i, x - i mod 2) of one round. An edge is kept in the column of
  // the check that owns it: spacelike edges of qubit (r, c) at row r, column (c + r mod 2) / 2,
  // timelike and diagonal edges at their lower check.
  function automatic store_loc_t store_loc(edge_ref_t e);
    logic [2:0] column;
    logic [1:0] kind;
    store_loc_t loc;

    if (e.kind == EDGE_SPACE) begin
      column = e.col[3:1] + {2'd0, e.col[0] & e.row[0]};
      kind   = {1'b0, e.row[0] ^ e.col[0]};
    end else begin
      column = e.col[SlotWidth-1:0] + {2'd0, e.row[0]};
      kind   = (e.kind == EDGE_TIME) ? 2'd2 : 2'd3;
    end

    loc.bank = {e.round[0], column[0]};
    loc.addr = {e.round[RoundWidth-1:1], column[2:1]};
    loc.pos  = (e.row == 4'd13) ? 6'd50 + {4'd0, kind} : {e.row, kind};
    return loc;
  endfunction

endpackage
