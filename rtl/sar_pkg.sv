package sar_pkg;

  // lattice
  localparam int unsigned CheckRows = 14;
  localparam int unsigned CheckSlots = 6;
  localparam int unsigned Checks = 84;
  localparam int unsigned QubitRows = 13;
  localparam int unsigned QubitCols = 13;
  localparam int unsigned Qubits = 169;
  localparam int unsigned WindowRounds = 26;
  localparam int unsigned HalfRounds = 13;
  localparam int unsigned Vertices = 2184;
  localparam int unsigned BoundaryVertex = 2184;
  localparam int unsigned RootRecords = 2185;
  localparam int unsigned EdgesPerRound = 337;
  localparam int unsigned Edges = 8762;
  localparam int unsigned IncidentSlots = 9;
  localparam int unsigned EdgeClasses = 8;

  // widths
  localparam int unsigned RoundWidth = 5;
  localparam int unsigned RowWidth = 4;
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned CheckWidth = 7;
  localparam int unsigned VertexWidth = 12;
  localparam int unsigned EdgeAddrWidth = 14;
  localparam int unsigned ClassWidth = 3;
  localparam int unsigned WeightWidth = 4;
  localparam int unsigned SizeWidth = 12;
  localparam int unsigned RoundIndexWidth = 32;
  localparam int unsigned BudgetWidth = 16;
  localparam int unsigned LatencyWidth = 16;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned TagWidth = 6;

  // capacities
  localparam int unsigned Lanes = 4;
  localparam int unsigned Banks = 4;
  localparam int unsigned DefectDepth = 512;
  localparam int unsigned DefectCountWidth = 10;
  localparam int unsigned StoreDepth = 1024;
  localparam int unsigned StackDepth = 546;
  localparam int unsigned Contexts = 4;
  localparam int unsigned SlotCount = 3;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned StampDepth = 6;
  localparam int unsigned HistBins = 16;

  // budget
  localparam int unsigned BudgetReset = 7000;
  localparam int unsigned BudgetMin = 32;
  localparam int unsigned AbortLatency = 32;

  // registers
  localparam int unsigned ApbAddrWidth = 12;
  localparam logic [31:0] IdValue = 32'h5355_4644;
  localparam logic [31:0] WeightsReset = 32'h8888_8888;
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegBudget = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegWeights = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegActiveWeights = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegLatLast = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegLatMax = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegCntRecords = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegCntFailBudget = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegCntFailDefect = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegCntFailEdge = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegCntFailPeel = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegCntFailSeq = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegCntDropped = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegCntSeqErr = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] RegHist = 12'h040;

  typedef logic [RoundWidth-1:0] round_t;
  typedef logic [VertexWidth-1:0] vertex_t;
  typedef logic [EdgeAddrWidth-1:0] edge_addr_t;
  typedef logic [ClassWidth-1:0] edge_class_t;
  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic [SizeWidth-1:0] size_t;
  typedef logic [RoundIndexWidth-1:0] round_index_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [Checks-1:0] check_mask_t;
  typedef logic [Qubits-1:0] qubit_mask_t;
  typedef logic [EdgeClasses*WeightWidth-1:0] weight_table_t;

  // a check vertex by coordinates; lexical order equals dense index order
  typedef struct packed {
    round_t round;
    logic [RowWidth-1:0] row;
    logic [SlotWidth-1:0] slot;
  } coord_t;

  typedef enum logic [1:0] {
    EDGE_SPACE = 2'd0,
    EDGE_TIME  = 2'd1,
    EDGE_DIAG  = 2'd2
  } edge_kind_e;

  // row and col hold the qubit for a spacelike edge and the lower check otherwise
  typedef struct packed {
    round_t round;
    edge_kind_e kind;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] col;
  } edge_ref_t;

  typedef struct packed {
    logic stored;
    logic frozen;
    logic grown;
    logic forest;
    weight_t remaining;
  } edge_state_t;

  typedef struct packed {
    vertex_t parent;
    size_t size;
    logic parity;
    logic boundary;
    logic clustered;
    logic defect;
    logic claim;
    logic reached;
    logic residual;
  } uf_rec_t;

  typedef enum logic [2:0] {
    UF_FIND  = 3'd0,
    UF_UNITE = 3'd1,
    UF_SEED  = 3'd2,
    UF_CLAIM = 3'd3,
    UF_PEEL  = 3'd4
  } uf_op_e;

  typedef struct packed {
    logic set_reached;
    logic toggle_residual;
  } peel_update_t;

  typedef struct packed {
    vertex_t root_a;
    uf_rec_t root_rec_a;
    uf_rec_t self_a;
    vertex_t root_b;
    uf_rec_t root_rec_b;
    vertex_t new_root;
    uf_rec_t new_rec;
    logic same;
    logic newly_a;
    logic newly_b;
    logic was_claimed;
  } uf_rsp_t;

  typedef enum logic [1:0] {
    EDGE_READ     = 2'd0,
    EDGE_WRITE    = 2'd1,
    EDGE_UNFREEZE = 2'd2
  } edge_op_e;

  typedef struct packed {
    logic valid;
    edge_ref_t edge_ref;
    coord_t other;
    logic other_boundary;
    edge_class_t edge_class;
    edge_state_t state;
  } incident_t;

  typedef enum logic [2:0] {
    CAUSE_NONE     = 3'd0,
    CAUSE_BUDGET   = 3'd1,
    CAUSE_DEFECT   = 3'd2,
    CAUSE_EDGE     = 3'd3,
    CAUSE_PEEL     = 3'd4,
    CAUSE_SEQUENCE = 3'd5
  } cause_e;

  typedef enum logic [2:0] {
    PHASE_IDLE   = 3'd0,
    PHASE_SEED   = 3'd1,
    PHASE_GROW   = 3'd2,
    PHASE_PEEL   = 3'd3,
    PHASE_COMMIT = 3'd4,
    PHASE_WAIT   = 3'd5,
    PHASE_CLEAR  = 3'd6
  } phase_e;

  // input beat
  localparam int unsigned BeatWidth = 128;
  localparam int unsigned BeatFinalBit = 84;
  localparam int unsigned BeatIndexLsb = 96;

  // output record, bit 0 first
  typedef struct packed {
    logic [38:0] reserved;
    logic [4:0] rounds;
    round_index_t first_round;
    logic [3:0] generation;
    logic last;
    logic final_window;
    cause_e cause;
    logic failed;
    logic observable;
    qubit_mask_t flips;
  } record_t;

  localparam int unsigned RecordWidth = $bits(record_t);

  // plaquette column of check (row, slot)
  function automatic logic [3:0] plaquette_col(logic [RowWidth-1:0] row, logic [SlotWidth-1:0] slot);
    return {slot, 1'b1} + {3'd0, row[0]};
  endfunction

  // slot of the check on plaquette (row, col)
  function automatic logic [SlotWidth-1:0] plaquette_slot(logic [RowWidth-1:0] row, logic [3:0] col);
    logic [3:0] shifted;
    shifted = col - 4'd1 - {3'd0, row[0]};
    return shifted[3:1];
  endfunction

  // dense vertex index 84t + 6i + s, one shift-add stage
  function automatic vertex_t vertex_index(coord_t v);
    vertex_t t84;
    vertex_t i6;
    t84 = (vertex_t'(v.round) << 6) + (vertex_t'(v.round) << 4) + (vertex_t'(v.round) << 2);
    i6 = (vertex_t'(v.row) << 2) + (vertex_t'(v.row) << 1);
    return t84 + i6 + vertex_t'(v.slot);
  endfunction

  // in-round check index 6i + s
  function automatic logic [CheckWidth-1:0] check_index(logic [RowWidth-1:0] row, logic [SlotWidth-1:0] slot);
    return (CheckWidth'(row) << 2) + (CheckWidth'(row) << 1) + CheckWidth'(slot);
  endfunction

  // hook partner of check (row, slot); none for even rows below 13 at slot 0
  function automatic logic hook_has_partner(logic [RowWidth-1:0] row, logic [SlotWidth-1:0] slot);
    return !(row[0] == 1'b0 && row != 4'd13 && slot == '0);
  endfunction

  function automatic logic [RowWidth+SlotWidth-1:0] hook_partner(logic [RowWidth-1:0] row,
                                                                 logic [SlotWidth-1:0] slot);
    if (row == 4'd13) return {4'd12, slot};
    if (row[0]) return {row + 4'd1, slot};
    return {row + 4'd1, slot - 3'd1};
  endfunction

  // hook qubit (r, c) of check (row, slot)
  function automatic logic [7:0] hook_qubit(logic [RowWidth-1:0] row, logic [SlotWidth-1:0] slot);
    logic [3:0] col;
    col = plaquette_col(row, slot) - 4'd1;
    if (row == 4'd13) return {4'd12, col};
    return {row, col};
  endfunction

  // the one or two checks of qubit (r, c) in plaquette coordinates
  function automatic logic [9:0] qubit_first_check(logic [3:0] r, logic [3:0] c);
    // {exists, row, col}; the col field is the plaquette column
    if (r[0] ^ c[0]) return {c != 4'd0, 1'b0, r, c};
    return {c != 4'd12, 1'b0, r, c + 4'd1};
  endfunction

  function automatic logic [9:0] qubit_second_check(logic [3:0] r, logic [3:0] c);
    if (r[0] ^ c[0]) return {c != 4'd12, 1'b0, r + 4'd1, c + 4'd1};
    return {c != 4'd0, 1'b0, r + 4'd1, c};
  endfunction

  // edge class
  function automatic edge_class_t edge_class(edge_ref_t e);
    unique case (e.kind)
      EDGE_SPACE: begin
        if (e.col == 4'd0) return 3'd2;
        if (e.col == 4'd12) return 3'd3;
        return (e.row[0] ^ e.col[0]) ? 3'd0 : 3'd1;
      end
      EDGE_TIME: return 3'd4;
      default: return hook_has_partner(e.row, e.col[SlotWidth-1:0]) ? 3'd5 : 3'd6;
    endcase
  endfunction

  // the data qubit number 13r + c that an edge carries, if any
  function automatic logic edge_has_qubit(edge_ref_t e);
    return e.kind != EDGE_TIME;
  endfunction

  function automatic logic [7:0] edge_qubit(edge_ref_t e);
    logic [7:0] rc;
    rc = (e.kind == EDGE_SPACE) ? {e.row, e.col} : hook_qubit(e.row, e.col[SlotWidth-1:0]);
    return (8'(rc[7:4]) << 3) + (8'(rc[7:4]) << 2) + 8'(rc[7:4]) + 8'(rc[3:0]);
  endfunction

  // flat edge address 337t + k, used for ordering and in records of the model
  function automatic edge_addr_t edge_addr(edge_ref_t e);
    edge_addr_t t337;
    edge_addr_t k;
    t337 = (edge_addr_t'(e.round) << 8) + (edge_addr_t'(e.round) << 6) + (edge_addr_t'(e.round) << 4) + edge_addr_t'(e.round);
    unique case (e.kind)
      EDGE_SPACE: k = (edge_addr_t'(e.row) << 3) + (edge_addr_t'(e.row) << 2) + edge_addr_t'(e.row) + edge_addr_t'(e.col);
      EDGE_TIME: k = edge_addr_t'(169) + edge_addr_t'(check_index(e.row, e.col[SlotWidth-1:0]));
      default: k = edge_addr_t'(253) + edge_addr_t'(check_index(e.row, e.col[SlotWidth-1:0]));
    endcase
    return t337 + k;
  endfunction

  // lower endpoint (always a check of the edge's round)
  function automatic coord_t edge_lower(edge_ref_t e);
    logic [9:0] first;
    logic [9:0] second;
    coord_t v;
    v.round = e.round;
    if (e.kind == EDGE_SPACE) begin
      first = qubit_first_check(e.row, e.col);
      second = qubit_second_check(e.row, e.col);
      if (first[9]) begin
        v.row = first[7:4];
        v.slot = plaquette_slot(first[7:4], first[3:0]);
      end else begin
        v.row = second[7:4];
        v.slot = plaquette_slot(second[7:4], second[3:0]);
      end
    end else begin
      v.row = e.row;
      v.slot = e.col[SlotWidth-1:0];
    end
    return v;
  endfunction

  // upper endpoint; boundary is set when it is the boundary vertex
  // last_round is K - 1 and top_open is set for a window that is not final
  function automatic coord_t edge_upper(edge_ref_t e, round_t last_round, logic top_open, output logic boundary);
    logic [9:0] first;
    logic [9:0] second;
    logic [RowWidth+SlotWidth-1:0] partner;
    coord_t v;
    v = edge_lower(e);
    boundary = 1'b0;
    unique case (e.kind)
      EDGE_SPACE: begin
        first = qubit_first_check(e.row, e.col);
        second = qubit_second_check(e.row, e.col);
        if (first[9] && second[9]) begin
          v.row = second[7:4];
          v.slot = plaquette_slot(second[7:4], second[3:0]);
        end else begin
          boundary = 1'b1;
        end
      end
      EDGE_TIME: begin
        v.round = e.round + 5'd1;
        boundary = top_open && e.round == last_round;
      end
      default: begin
        partner = hook_partner(e.row, e.col[SlotWidth-1:0]);
        v.round = e.round + 5'd1;
        v.row = partner[6:3];
        v.slot = partner[2:0];
        boundary = !hook_has_partner(e.row, e.col[SlotWidth-1:0]) || (top_open && e.round == last_round);
      end
    endcase
    return v;
  endfunction

  // the timelike and diagonal edges of the last round exist only with an open top
  function automatic logic edge_exists(edge_ref_t e, round_t last_round, logic top_open);
    if (e.round > last_round) return 1'b0;
    if (e.kind == EDGE_SPACE) return 1'b1;
    return top_open || e.round != last_round;
  endfunction

  // incident edges of a check vertex in ascending edge address; slots that do not exist are invalid
  function automatic logic [IncidentSlots-1:0] incident_valid(coord_t v, round_t last_round, logic top_open);
    logic [IncidentSlots-1:0] ok;
    logic up;
    up = (v.round < last_round) || top_open;
    ok[0] = v.round != '0;
    ok[1] = v.round != '0 && ((v.row[0] && v.slot != 3'd5) || (!v.row[0] && v.row != 4'd0));
    ok[2] = v.round != '0 && v.row == 4'd12;
    ok[3] = v.row != 4'd0;
    ok[4] = v.row != 4'd0;
    ok[5] = v.row != 4'd13;
    ok[6] = v.row != 4'd13;
    ok[7] = up;
    ok[8] = up;
    return ok;
  endfunction

  function automatic edge_ref_t incident_edge(coord_t v, int unsigned index);
    edge_ref_t e;
    logic [3:0] col;
    col = plaquette_col(v.row, v.slot);
    e.round = v.round;
    e.kind = EDGE_SPACE;
    e.row = v.row;
    e.col = {1'b0, v.slot};
    unique case (index)
      0: begin
        e.round = v.round - 5'd1;
        e.kind = EDGE_TIME;
      end
      1: begin
        e.round = v.round - 5'd1;
        e.kind = EDGE_DIAG;
        e.row = v.row - 4'd1;
        e.col = v.row[0] ? {1'b0, v.slot + 3'd1} : {1'b0, v.slot};
      end
      2: begin
        e.round = v.round - 5'd1;
        e.kind = EDGE_DIAG;
        e.row = 4'd13;
      end
      3: begin
        e.row = v.row - 4'd1;
        e.col = col - 4'd1;
      end
      4: begin
        e.row = v.row - 4'd1;
        e.col = col;
      end
      5: e.col = col - 4'd1;
      6: e.col = col;
      7: e.kind = EDGE_TIME;
      default: e.kind = EDGE_DIAG;
    endcase
    return e;
  endfunction

endpackage
