module sar_uf_slot
  import sar_pkg::*;
  import sar_uf_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic start,
    input vertex_t start_vertex,
    input logic start_own,
    input logic finish,

    input logic [BUFFER_DEPTH-1:0] buffer_valid,
    input vertex_t buffer_vertex[BUFFER_DEPTH],
    input uf_rec_t buffer_rec[BUFFER_DEPTH],
    input logic [BUFFER_DEPTH-1:0] buffer_root,
    input logic [BUFFER_DEPTH-1:0] buffer_updated,
    input logic [BUFFER_DEPTH-1:0] buffer_written,
    input uf_update_t update,

    input logic grant,
    input logic result_valid,
    input uf_rec_t result_rec,

    output logic request,
    output vertex_t vertex,
    output logic done,
    output held_t held,
    output logic [BUFFER_DEPTH-1:0] held_hit,
    output uf_rec_t self_rec,
    output logic busy
);

  slot_state_e state_q;
  slot_state_e state_d;
  vertex_t vertex_q;
  vertex_t vertex_d;
  uf_rec_t rec_q;
  uf_rec_t rec_d;
  uf_rec_t self_q;
  uf_rec_t self_d;
  logic first_q;
  logic first_d;
  logic own_q;

  logic [BUFFER_DEPTH-1:0] lookup_hit;
  uf_rec_t lookup_rec;
  logic record_valid;
  uf_rec_t record;
  logic record_root;
  held_t current;
  logic [BUFFER_DEPTH-1:0] hit_q;
  logic [BUFFER_DEPTH-1:0] hit_d;
  logic at_winner;
  logic at_loser;
  logic moved;

  // forwarding lookup
  always_comb begin
    lookup_rec = '0;
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      lookup_hit[i] = buffer_valid[i] && buffer_vertex[i] == vertex_q;
      if (lookup_hit[i]) begin
        lookup_rec = lookup_rec | buffer_rec[i];
      end
    end
  end

  assign current = snoop('{vertex: vertex_q, rec: rec_q}, update, !own_q);

  // The entries of the held root are kept as a mask from the lookup compare of the cycle before.
  // Since then only the entries of the union broadcast now have changed, and these hold its winner
  // and its loser, so the snoop's compares mend the mask without a compare with the whole buffer.
  // The buffer holds a vertex at most once. held_hit leaves from the register.
  assign at_winner = update.valid && vertex_q == update.vertex;
  assign at_loser = update.valid && update.linked && vertex_q == update.loser;
  assign moved = !own_q && at_loser && !at_winner;
  assign hit_d = (hit_q & ~buffer_written) | (buffer_updated & {BUFFER_DEPTH{at_winner || moved}}) |
      (buffer_written & ~buffer_updated & {BUFFER_DEPTH{at_loser && !moved}});

  // One hop. A buffer hit takes the root test from the entry's root bit, so the parent compare
  // is only on the bank result.
  always_comb begin
    record_valid = 1'b0;
    record = result_rec;
    record_root = result_rec.parent == vertex_q;
    if (state_q == SLOT_LOOKUP && |lookup_hit) begin
      record_valid = 1'b1;
      record = lookup_rec;
      record_root = |(lookup_hit & buffer_root);
    end else if (state_q == SLOT_WAIT && result_valid) begin
      record_valid = 1'b1;
    end
  end

  always_comb begin
    state_d = state_q;
    vertex_d = vertex_q;
    rec_d = rec_q;
    self_d = self_q;
    first_d = first_q;

    // An idle slot follows the start vertex, so that the late start only moves the state. A
    // slot is always idle when its context is allocated.
    unique case (state_q)
      SLOT_IDLE: begin
        vertex_d = start_vertex;
      end
      SLOT_LOOKUP: begin
        if (!(|lookup_hit)) begin
          state_d = SLOT_REQUEST;
        end
      end
      SLOT_REQUEST: begin
        if (grant) begin
          state_d = SLOT_WAIT;
        end
      end
      SLOT_DONE: begin
        vertex_d = current.vertex;
        rec_d = current.rec;
      end
      default: ;
    endcase

    // A root's parent is its own vertex, so the next vertex and the record are loaded without
    // waiting for the root test. The record is only read once the slot is done.
    if (record_valid) begin
      first_d = 1'b0;
      if (first_q) begin
        self_d = record;
      end
      rec_d = record;
      if (!own_q) begin
        vertex_d = record.parent;
      end
      state_d = (own_q || record_root) ? SLOT_DONE : SLOT_LOOKUP;
    end

    if (finish) begin
      state_d = SLOT_IDLE;
    end
    if (start) begin
      state_d = SLOT_LOOKUP;
      first_d = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q <= SLOT_IDLE;
      first_q <= 1'b0;
      own_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      first_q <= first_d;
      if (state_q == SLOT_IDLE) begin
        own_q <= start_own;
      end
    end
  end

  // data, qualified by the state
  always_ff @(posedge clk) begin
    hit_q <= (state_q == SLOT_DONE) ? hit_d : lookup_hit;
    vertex_q <= vertex_d;
    rec_q <= rec_d;
    self_q <= self_d;
  end

  assign request = state_q == SLOT_REQUEST;
  assign vertex = vertex_q;
  assign done = state_q == SLOT_DONE;
  assign held = current;
  assign held_hit = hit_q;
  assign self_rec = self_q;
  assign busy = state_q != SLOT_IDLE;
endmodule
