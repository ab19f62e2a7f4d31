package sar_uf_pkg;
  import sar_pkg::*;

  // a vertex with its current record
  typedef struct packed {
    vertex_t vertex;
    uf_rec_t rec;
  } held_t;

  // One committed change to the root table, broadcast for one cycle. A union also links the
  // loser, and every holder of the loser's record moves to the winner.
  typedef struct packed {
    logic valid;
    vertex_t vertex;
    uf_rec_t rec;
    logic linked;
    vertex_t loser;
    uf_rec_t loser_rec;
  } uf_update_t;

  typedef enum logic [2:0] {
    SLOT_IDLE    = 3'd0,
    SLOT_LOOKUP  = 3'd1,
    SLOT_REQUEST = 3'd2,
    SLOT_WAIT    = 3'd3,
    SLOT_DONE    = 3'd4
  } slot_state_e;

  typedef enum logic [1:0] {
    CONTEXT_FREE    = 2'd0,
    CONTEXT_FIND    = 2'd1,
    CONTEXT_READY   = 2'd2,
    CONTEXT_RESPOND = 2'd3
  } context_state_e;

  typedef enum logic [1:0] {
    ACCESS_READ      = 2'd0,
    ACCESS_WRITEBACK = 2'd1,
    ACCESS_COMPRESS  = 2'd2
  } access_e;

  // the record of a word whose valid bit is clear
  function automatic uf_rec_t fresh_record(vertex_t vertex);
    uf_rec_t rec;
    rec = '0;
    rec.parent = vertex;
    rec.size = size_t'(1);
    return rec;
  endfunction

  // Brings a held record up to date with this cycle's update. A root holder follows its root
  // into the winner of a union, and a holder of its own record keeps the vertex.
  function automatic held_t snoop(held_t held, uf_update_t update, logic follow);
    held_t result;
    result = held;
    if (update.valid && held.vertex == update.vertex) begin
      result.rec = update.rec;
    end else if (update.valid && update.linked && held.vertex == update.loser) begin
      if (follow) begin
        result.vertex = update.vertex;
        result.rec = update.rec;
      end else begin
        result.rec = update.loser_rec;
      end
    end
    return result;
  endfunction

endpackage
