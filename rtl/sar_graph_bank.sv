module sar_graph_bank
  import sar_pkg::*;
  import sar_graph_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic clear,
    input weight_table_t weights,

    input logic issue_valid,
    input logic issue_vertex,
    input bank_addr_t issue_addr,
    input edge_op_e issue_op,
    input pos_t issue_pos,
    input edge_state_t issue_wdata,

    input logic read_expand,
    input logic [IncidentSlots-1:0] read_slot_hit,
    input pos_t read_slot_pos[IncidentSlots],
    input edge_class_t read_slot_class[IncidentSlots],

    output edge_state_t slot_state[IncidentSlots],
    output edge_state_t lane_state,

    output logic reserved,
    output logic write_busy,
    output logic active
);

  sar_ram_if #(
      .WIDTH(WordWidth),
      .DEPTH(BankDepth)
  ) ram ();

  logic [BankDepth-1:0] word_valid_q;

  // read stage
  logic read_valid_q;
  logic read_vertex_q;
  bank_addr_t port_addr_q;
  edge_op_e read_op_q;
  pos_t read_pos_q;
  edge_state_t read_wdata_q;
  logic read_may_write;
  logic reserved_q;

  // data stage
  logic data_valid_q;
  logic data_vertex_q;
  bank_addr_t data_addr_q;
  logic data_expand_q;
  logic [IncidentSlots-1:0] data_slot_hit_q;
  pos_t data_slot_pos_q[IncidentSlots];
  edge_class_t data_slot_class_q[IncidentSlots];
  pos_t data_pos_q;
  edge_state_t data_wdata_q;
  logic data_word_valid_q;
  logic data_forward_q;
  logic [WordSlots-1:0] data_expand_hit_q;
  logic [WordSlots-1:0] data_write_hit_q;
  logic [WordSlots-1:0] data_unfreeze_hit_q;

  // write-back stage
  logic wb_valid_q;
  word_t wb_word_q;

  word_t old_word;
  word_t new_word;
  logic [WordSlots-1:0] changed;
  logic changing;
  logic [WordSlots-1:0] read_expand_hit;
  logic [WordSlots-1:0] read_write_hit;
  logic [WordSlots-1:0] read_unfreeze_hit;
  weight_t expand_weight[WordSlots];
  weight_t slot_weight[IncidentSlots];

  // read stage
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      read_vertex_q <= issue_vertex;
      read_op_q <= issue_op;
      read_pos_q <= issue_pos;
      read_wdata_q <= issue_wdata;
    end
  end

  // port address
  // It takes the write-back address whenever the data stage may write, because the scheduler
  // grants no read into that cycle.
  always_ff @(posedge clk) begin
    if (reserved_q) begin
      port_addr_q <= data_addr_q;
    end else if (issue_valid) begin
      port_addr_q <= issue_addr;
    end
  end

  // An access that may write reserves the port for the cycle after its data stage. Whether it
  // writes is known too late to hold off the read that the scheduler grants in that data stage,
  // so a reserved cycle without a write stays unused.
  assign read_may_write = read_vertex_q ? read_expand :
      read_op_q == EDGE_WRITE || read_op_q == EDGE_UNFREEZE;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      reserved_q <= 1'b0;
    end else begin
      reserved_q <= read_valid_q && read_may_write;
    end
  end

  assign reserved = reserved_q;

  // port
  assign ram.req = read_valid_q || wb_valid_q;
  assign ram.we = wb_valid_q;
  assign ram.addr = port_addr_q;
  assign ram.wdata = wb_word_q;

  sar_ram_sp #(
      .WIDTH(WordWidth),
      .DEPTH(BankDepth)
  ) u_ram (
      .clk (clk),
      .port(ram.mem)
  );

  // valid bits
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      word_valid_q <= '0;
    end else if (wb_valid_q) begin
      word_valid_q[port_addr_q] <= 1'b1;
    end
  end

  // places that the access changes
  always_comb begin
    for (int unsigned p = 0; p < WordSlots; p++) begin
      read_expand_hit[p] = 1'b0;
      for (int unsigned k = 0; k < IncidentSlots; k++) begin
        read_expand_hit[p] = read_expand_hit[p] ||
            (read_slot_hit[k] && read_slot_pos[k] == pos_t'(p));
      end
      read_expand_hit[p] = read_expand_hit[p] && read_vertex_q && read_expand;
      read_write_hit[p] = !read_vertex_q && read_op_q == EDGE_WRITE && read_pos_q == pos_t'(p);
      read_unfreeze_hit[p] = !read_vertex_q && read_op_q == EDGE_UNFREEZE &&
          read_pos_q == pos_t'(p);
    end
  end

  // data stage
  // The change of each place is decoded a stage early and the forward select is taken from
  // changing, so that no flag of the access fans out to every place of the word.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      data_valid_q <= 1'b0;
      data_expand_hit_q <= '0;
      data_write_hit_q <= '0;
      data_unfreeze_hit_q <= '0;
      data_forward_q <= 1'b0;
    end else begin
      data_valid_q <= read_valid_q;
      data_expand_hit_q <= read_valid_q ? read_expand_hit : '0;
      data_write_hit_q <= read_valid_q ? read_write_hit : '0;
      data_unfreeze_hit_q <= read_valid_q ? read_unfreeze_hit : '0;
      data_forward_q <= read_valid_q && changing && port_addr_q == data_addr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      data_vertex_q <= read_vertex_q;
      data_addr_q <= port_addr_q;
      data_expand_q <= read_expand;
      data_slot_hit_q <= read_slot_hit;
      data_slot_pos_q <= read_slot_pos;
      data_slot_class_q <= read_slot_class;
      data_pos_q <= read_pos_q;
      data_wdata_q <= read_wdata_q;
      data_word_valid_q <= word_valid_q[port_addr_q];
    end
  end

  // The word read right after a read-modify-write of the same word is stale, because the write
  // lands one cycle later. It is replaced by the word being written.
  always_comb begin
    if (data_forward_q) begin
      old_word = wb_word_q;
    end else if (data_word_valid_q) begin
      old_word = ram.rdata;
    end else begin
      old_word = '0;
    end
  end

  // class weights of the expanded slots
  always_comb begin
    for (int unsigned k = 0; k < IncidentSlots; k++) begin
      slot_weight[k] = weights[data_slot_class_q[k]*WeightWidth+:WeightWidth];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < WordSlots; p++) begin
      expand_weight[p] = '0;
      for (int unsigned k = 0; k < IncidentSlots; k++) begin
        if (data_slot_hit_q[k] && data_slot_pos_q[k] == pos_t'(p)) begin
          expand_weight[p] = expand_weight[p] | slot_weight[k];
        end
      end
    end
  end

  // modify
  always_comb begin
    edge_state_t state;

    for (int unsigned p = 0; p < WordSlots; p++) begin
      state = old_word[p*StateWidth+:StateWidth];
      changed[p] = 1'b0;
      if (data_expand_hit_q[p]) begin
        changed[p] = !state.stored || state.frozen;
        if (!state.stored) begin
          state.stored = 1'b1;
          state.remaining = expand_weight[p];
        end
        state.frozen = 1'b0;
      end else if (data_write_hit_q[p]) begin
        changed[p] = 1'b1;
        state = data_wdata_q;
      end else if (data_unfreeze_hit_q[p]) begin
        changed[p]   = state.frozen;
        state.frozen = 1'b0;
      end
      new_word[p*StateWidth+:StateWidth] = state;
    end
  end

  // results: the state before the update, with a fresh edge's stored weight
  // The slots of one query hold distinct places of the word, so a fresh slot is stored with its
  // own class weight and the modified word need not be read back.
  always_comb begin
    edge_state_t prior;

    for (int unsigned k = 0; k < IncidentSlots; k++) begin
      prior = old_word[data_slot_pos_q[k]*StateWidth+:StateWidth];
      if (data_expand_q && !prior.stored) begin
        prior.remaining = slot_weight[k];
      end
      if (data_valid_q && data_vertex_q && data_slot_hit_q[k]) begin
        slot_state[k] = prior;
      end else begin
        slot_state[k] = '0;
      end
    end
  end

  assign lane_state = old_word[data_pos_q*StateWidth+:StateWidth];

  // write-back
  assign changing   = data_valid_q && changed != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= changing;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      wb_word_q <= new_word;
    end
  end

  assign write_busy = wb_valid_q;
  assign active = read_valid_q || data_valid_q;

endmodule
