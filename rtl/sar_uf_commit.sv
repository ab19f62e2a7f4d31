module sar_uf_commit
  import sar_pkg::*;
  import sar_uf_pkg::*;
#(
    parameter int unsigned CONTEXTS = 16,
    parameter int unsigned LANES = 4,
    parameter int unsigned BUFFER_DEPTH = 8,
    parameter int unsigned BOUNDARY = BoundaryVertex,
    localparam int unsigned LaneWidth = (LANES > 1) ? $clog2(LANES) : 1,
    localparam int unsigned CountWidth = $clog2(BUFFER_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [CONTEXTS-1:0] ready,
    input uf_op_e context_op[CONTEXTS],
    input vertex_t context_a[CONTEXTS],
    input vertex_t context_b[CONTEXTS],
    input logic [CONTEXTS-1:0] context_boundary,
    input tag_t context_tag[CONTEXTS],
    input logic [CONTEXTS-1:0] context_peel_side,
    input peel_update_t context_peel[CONTEXTS],
    input held_t context_root_a[CONTEXTS],
    input held_t context_root_b[CONTEXTS],
    input uf_rec_t context_self_a[CONTEXTS],
    input uf_rec_t context_self_b[CONTEXTS],
    input logic [BUFFER_DEPTH-1:0] context_hit_a[CONTEXTS],
    input logic [BUFFER_DEPTH-1:0] context_hit_b[CONTEXTS],

    input logic [BUFFER_DEPTH-1:0] buffer_free,
    input logic [BUFFER_DEPTH-1:0] buffer_written,
    input logic [  CountWidth-1:0] free_count,

    output logic [CONTEXTS-1:0] select,

    output logic write_valid,
    output logic write_pair,
    output held_t write_a,
    output held_t write_b,
    output logic [BUFFER_DEPTH-1:0] write_a_held,
    output logic write_a_winner,
    output logic write_a_loser,
    output logic [BUFFER_DEPTH-1:0] write_b_held,
    output logic write_b_winner,
    output logic write_b_loser,
    output logic write_b_wins,
    output uf_update_t update,

    output logic result_valid,
    output logic [LaneWidth-1:0] result_lane,
    output logic result_peel_side,
    output tag_t result_tag,
    output uf_rsp_t result,
    output vertex_t result_a,
    output vertex_t result_b,
    output uf_rec_t result_self_b,
    output logic result_has_b,
    output logic result_finds_a,

    output logic busy
);

  localparam int unsigned PerLane = CONTEXTS / LANES;

  typedef struct packed {
    uf_op_e op;
    logic boundary;
    tag_t tag;
    logic peel_side;
    peel_update_t peel;
    logic [LaneWidth-1:0] lane;
    held_t root_a;
    held_t root_b;
  } operands_t;

  logic [CONTEXTS-1:0] batch_q;
  logic [CONTEXTS-1:0] batch;
  logic [CONTEXTS-1:0] candidate;
  logic [CONTEXTS-1:0] pick;
  operands_t operands;
  logic room;
  logic [CountWidth-1:0] takes;

  logic valid_q;
  logic [CONTEXTS-1:0] chosen_q;
  uf_op_e op_q;
  logic boundary_q;
  tag_t tag_q;
  logic peel_side_q;
  peel_update_t peel_q;
  logic [LaneWidth-1:0] lane_q;
  held_t root_a_q;
  held_t root_b_q;
  vertex_t chosen_a;
  vertex_t chosen_b;
  uf_rec_t chosen_self_a;
  uf_rec_t chosen_self_b;
  logic [BUFFER_DEPTH-1:0] chosen_hit_a;
  logic [BUFFER_DEPTH-1:0] chosen_hit_b;

  held_t root_a;
  held_t root_b;
  logic same;
  logic a_wins;
  held_t winner;
  held_t loser;
  size_t merged_size;
  uf_rec_t merged;
  uf_rec_t linked;
  uf_rec_t changed;
  uf_update_t insert_d;
  uf_update_t update_q;

  logic [BUFFER_DEPTH-1:0] held_a;
  logic [BUFFER_DEPTH-1:0] held_b;
  logic a_at_vertex;
  logic a_at_loser;
  logic b_at_vertex;
  logic b_at_loser;
  logic follow_a;
  logic follow_b;
  logic a_is_update;
  logic b_is_update;
  logic a_wins_held;
  logic a_wins_over_update;
  logic update_wins_over_b;

  // Buffer entries of the held roots. The slots bring a mask of each root's entry from the cycle
  // before, and the entries that the previous commit has written since then hold its winner and
  // its loser, so each root's entry is one of the held mask, the winner's entry or the loser's
  // entry. The three are passed apart, so that the placement waits only for the two compares with
  // the broadcast.
  assign a_at_vertex = update_q.valid && root_a_q.vertex == update_q.vertex;
  assign a_at_loser = update_q.valid && update_q.linked && root_a_q.vertex == update_q.loser;
  assign b_at_vertex = update_q.valid && root_b_q.vertex == update_q.vertex;
  assign b_at_loser = update_q.valid && update_q.linked && root_b_q.vertex == update_q.loser;
  assign held_a = chosen_hit_a & ~buffer_written;
  assign held_b = chosen_hit_b & ~buffer_written;

  // Entries the commit in flight takes from the free ones this cycle: a record that has no
  // entry yet, or whose entry is clean. A root that the previous commit has just written has
  // a dirty entry.
  function automatic logic takes_entry(logic at_vertex, logic at_loser,
                                       logic [BUFFER_DEPTH-1:0] held,
                                       logic [BUFFER_DEPTH-1:0] free);
    return !at_vertex && !at_loser && !(|(held & ~free));
  endfunction

  // union by size, then the lower vertex
  function automatic logic wins(size_t size, vertex_t vertex, size_t other_size,
                                vertex_t other_vertex);
    return size > other_size || (size == other_size && vertex < other_vertex);
  endfunction

  always_comb begin
    takes = '0;
    if (valid_q) begin
      takes = CountWidth'(takes_entry(a_at_vertex, a_at_loser, held_a, buffer_free));
      if (op_q == UF_UNITE && !boundary_q) begin
        takes = takes + CountWidth'(takes_entry(b_at_vertex, b_at_loser, held_b, buffer_free));
      end
    end
  end

  // Ready contexts are served in batches, lowest lane first inside a batch, so a context
  // waits at most one batch however often the lower lanes become ready.
  assign room  = free_count >= takes + CountWidth'(2);
  assign batch = (|(batch_q & ready)) ? batch_q : ready;

  always_comb begin
    logic found;
    candidate = '0;
    found = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (batch[c] && ready[c] && !found) begin
        candidate[c] = 1'b1;
        found = 1'b1;
      end
    end
  end

  assign pick   = room ? candidate : '0;
  assign select = pick;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      batch_q <= '0;
    end else begin
      batch_q <= batch & ready & ~pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= |pick;
    end
  end

  // The operands of the candidate are loaded whether or not it is picked. They are read only
  // while valid_q is set, so the late room check gates the valid bit alone. Only the roots and
  // the fields that steer the union are copied. The rest stays in the picked context, which
  // keeps it for the cycle after the pick, and is read there through the registered choice, to
  // keep the load of the candidate select small.
  always_comb begin
    operands = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      operands = operands | ({$bits(
          operands_t
      ) {candidate[c]}} & operands_t
'{
          op: context_op[c],
          boundary: context_boundary[c],
          tag: context_tag[c],
          peel_side: context_peel_side[c],
          peel: context_peel[c],
          lane: LaneWidth'(c / PerLane),
          root_a: context_root_a[c],
          root_b: context_root_b[c]
      }
      );
    end
  end

  always_ff @(posedge clk) begin
    if (|candidate) begin
      chosen_q <= candidate;
      op_q <= operands.op;
      boundary_q <= operands.boundary;
      tag_q <= operands.tag;
      peel_side_q <= operands.peel_side;
      peel_q <= operands.peel;
      lane_q <= operands.lane;
      root_a_q <= operands.root_a;
      root_b_q <= operands.root_b;
    end
  end

  always_comb begin
    chosen_a = '0;
    chosen_b = '0;
    chosen_self_a = '0;
    chosen_self_b = '0;
    chosen_hit_a = '0;
    chosen_hit_b = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (chosen_q[c]) begin
        chosen_a = chosen_a | context_a[c];
        chosen_b = chosen_b | context_b[c];
        chosen_self_a = chosen_self_a | context_self_a[c];
        chosen_self_b = chosen_self_b | context_self_b[c];
        chosen_hit_a = chosen_hit_a | context_hit_a[c];
        chosen_hit_b = chosen_hit_b | context_hit_b[c];
      end
    end
  end

  // bypass of the previous commit
  assign root_a = snoop(root_a_q, update_q, op_q != UF_PEEL);
  assign root_b = snoop(root_b_q, update_q, 1'b1);

  // A snooped root is either the held root or the previous winner as committed. The union
  // choice is compared for each case on registers and then picked, to keep the compares off the
  // path into the buffer placement.
  assign follow_a = op_q != UF_PEEL && a_at_loser && !a_at_vertex;
  assign follow_b = b_at_loser && !b_at_vertex;

  assign a_is_update = a_at_vertex || follow_a;
  assign b_is_update = b_at_vertex || follow_b;
  assign a_wins_held = wins(root_a_q.rec.size, root_a_q.vertex, root_b_q.rec.size, root_b_q.vertex);
  assign a_wins_over_update = wins(
      root_a_q.rec.size, root_a_q.vertex, update_q.rec.size, update_q.vertex
  );
  assign update_wins_over_b = wins(
      update_q.rec.size, update_q.vertex, root_b_q.rec.size, root_b_q.vertex
  );

  always_comb begin
    same   = 1'b0;
    a_wins = a_wins_held;
    if (a_is_update && b_is_update) begin
      same   = 1'b1;
      a_wins = 1'b0;
    end else if (a_is_update) begin
      a_wins = update_wins_over_b;
    end else if (b_is_update) begin
      a_wins = a_wins_over_update;
    end else begin
      same = root_a_q.vertex == root_b_q.vertex;
    end
  end

  assign winner = a_wins ? root_a : root_b;
  assign loser = a_wins ? root_b : root_a;
  // The sizes of both roots are taken from the registers on either side of their snoops and the
  // sum is picked after them, so the adders do not wait for the vertex compares. A union reads
  // the size only when its roots differ, so at most one of them is the previous winner.
  assign merged_size = a_is_update ? update_q.rec.size + root_b_q.rec.size :
      b_is_update ? root_a_q.rec.size + update_q.rec.size : root_a_q.rec.size + root_b_q.rec.size;

  always_comb begin
    merged = winner.rec;
    merged.size = merged_size;
    merged.parity = root_a.rec.parity ^ root_b.rec.parity;
    merged.boundary = root_a.rec.boundary | root_b.rec.boundary;
    merged.clustered = 1'b1;

    linked = loser.rec;
    linked.parent = winner.vertex;
    linked.clustered = 1'b1;

    changed = root_a.rec;
    unique case (op_q)
      UF_UNITE: begin
        changed.clustered = 1'b1;
        changed.boundary  = root_a.rec.boundary | boundary_q;
      end
      UF_SEED: begin
        changed.parity = 1'b1;
        changed.clustered = 1'b1;
        changed.defect = 1'b1;
      end
      UF_CLAIM: changed.claim = 1'b1;
      UF_PEEL: begin
        changed.reached  = root_a.rec.reached | peel_q.set_reached;
        changed.residual = root_a.rec.residual ^ peel_q.toggle_residual;
      end
      default:  ;
    endcase
  end

  always_comb begin
    insert_d = '0;
    insert_d.valid = valid_q;
    if (op_q == UF_UNITE && !boundary_q && !same) begin
      insert_d.vertex = winner.vertex;
      insert_d.rec = merged;
      insert_d.linked = 1'b1;
      insert_d.loser = loser.vertex;
      insert_d.loser_rec = linked;
    end else begin
      insert_d.vertex = root_a.vertex;
      insert_d.rec = changed;
    end
  end

  // buffer writes by root, a first
  assign write_valid = valid_q;
  assign write_pair  = insert_d.linked;

  always_comb begin
    write_a = '{vertex: root_a.vertex, rec: changed};
    write_b = '{vertex: root_b.vertex, rec: merged};
    if (insert_d.linked) begin
      write_a.rec = a_wins ? merged : linked;
      write_b.rec = a_wins ? linked : merged;
    end
  end

  assign write_a_held   = held_a;
  assign write_a_winner = a_is_update;
  assign write_a_loser  = a_at_loser && !follow_a;
  assign write_b_held   = held_b;
  assign write_b_winner = b_is_update;
  assign write_b_loser  = b_at_loser && !follow_b;
  assign write_b_wins   = insert_d.linked && !a_wins;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      update_q <= '0;
    end else begin
      update_q <= insert_d;
    end
  end

  assign update = update_q;

  // response
  always_comb begin
    result = '0;
    result.root_a = root_a.vertex;
    result.root_rec_a = root_a.rec;
    result.self_a = (op_q == UF_PEEL) ? root_a.rec : chosen_self_a;
    result.new_root = insert_d.vertex;
    result.new_rec = insert_d.rec;
    if (op_q == UF_UNITE) begin
      result.newly_a = chosen_a == root_a.vertex && !root_a.rec.clustered;
      if (boundary_q) begin
        result.root_b = vertex_t'(BOUNDARY);
      end else begin
        result.root_b = root_b.vertex;
        result.root_rec_b = root_b.rec;
        result.same = same;
        result.newly_b = chosen_b == root_b.vertex && !root_b.rec.clustered;
      end
    end
    if (op_q == UF_CLAIM) begin
      result.was_claimed = root_a.rec.claim;
    end
  end

  assign result_valid = valid_q;
  assign result_lane = lane_q;
  assign result_peel_side = peel_side_q;
  assign result_tag = tag_q;
  assign result_a = chosen_a;
  assign result_b = chosen_b;
  assign result_self_b = chosen_self_b;
  assign result_has_b = op_q == UF_UNITE && !boundary_q;
  assign result_finds_a = op_q == UF_UNITE || op_q == UF_CLAIM;

  assign busy = valid_q || update_q.valid || |batch_q;
endmodule
