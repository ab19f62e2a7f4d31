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

    input logic [BUFFER_DEPTH-1:0] buffer_valid,
    input logic [BUFFER_DEPTH-1:0] buffer_free,
    input vertex_t buffer_vertex[BUFFER_DEPTH],
    input logic [CountWidth-1:0] free_count,

    output logic [CONTEXTS-1:0] select,

    output uf_update_t insert,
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

  logic [CONTEXTS-1:0] batch_q;
  logic [CONTEXTS-1:0] batch;
  logic [CONTEXTS-1:0] pick;
  logic room;
  logic [CountWidth-1:0] takes;

  logic valid_q;
  uf_op_e op_q;
  vertex_t a_q;
  vertex_t b_q;
  logic boundary_q;
  tag_t tag_q;
  logic peel_side_q;
  peel_update_t peel_q;
  logic [LaneWidth-1:0] lane_q;
  held_t root_a_q;
  held_t root_b_q;
  uf_rec_t self_a_q;
  uf_rec_t self_b_q;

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

  // Entries the commit in flight takes from the free ones this cycle: a record that has no
  // entry yet, or whose entry is clean. A root that the previous commit has just written has
  // a dirty entry.
  function automatic logic takes_entry(
      vertex_t vertex, logic previous_valid, vertex_t previous_vertex, logic previous_linked,
      vertex_t previous_loser, logic [BUFFER_DEPTH-1:0] valid, logic [BUFFER_DEPTH-1:0] free,
      vertex_t entries[BUFFER_DEPTH]);
    logic busy_hit;
    if (previous_valid &&
        (vertex == previous_vertex || (previous_linked && vertex == previous_loser))) begin
      return 1'b0;
    end
    busy_hit = 1'b0;
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      busy_hit = busy_hit | (valid[i] && !free[i] && entries[i] == vertex);
    end
    return !busy_hit;
  endfunction

  always_comb begin
    takes = '0;
    if (valid_q) begin
      takes = CountWidth'(takes_entry(
        root_a_q.vertex,
        update_q.valid,
        update_q.vertex,
        update_q.linked,
        update_q.loser,
        buffer_valid,
        buffer_free,
        buffer_vertex
      ));
      if (op_q == UF_UNITE && !boundary_q) begin
        takes = takes + CountWidth'(takes_entry(
          root_b_q.vertex,
          update_q.valid,
          update_q.vertex,
          update_q.linked,
          update_q.loser,
          buffer_valid,
          buffer_free,
          buffer_vertex
        ));
      end
    end
  end

  // Ready contexts are served in batches, lowest lane first inside a batch, so a context
  // waits at most one batch however often the lower lanes become ready.
  assign room  = free_count >= takes + CountWidth'(2);
  assign batch = (|(batch_q & ready)) ? batch_q : ready;

  always_comb begin
    logic found;
    pick  = '0;
    found = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (batch[c] && ready[c] && room && !found) begin
        pick[c] = 1'b1;
        found   = 1'b1;
      end
    end
  end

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

  // operands of the picked context
  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (pick[c]) begin
        op_q <= context_op[c];
        a_q <= context_a[c];
        b_q <= context_b[c];
        boundary_q <= context_boundary[c];
        tag_q <= context_tag[c];
        peel_side_q <= context_peel_side[c];
        peel_q <= context_peel[c];
        lane_q <= LaneWidth'(c / PerLane);
        root_a_q <= context_root_a[c];
        root_b_q <= context_root_b[c];
        self_a_q <= context_self_a[c];
        self_b_q <= context_self_b[c];
      end
    end
  end

  // bypass of the previous commit
  assign root_a = snoop(root_a_q, update_q, op_q != UF_PEEL);
  assign root_b = snoop(root_b_q, update_q, 1'b1);

  // union by size, then the lower vertex
  assign same = root_a.vertex == root_b.vertex;
  assign a_wins = root_a.rec.size > root_b.rec.size ||
      (root_a.rec.size == root_b.rec.size && root_a.vertex < root_b.vertex);
  assign winner = a_wins ? root_a : root_b;
  assign loser = a_wins ? root_b : root_a;
  assign merged_size = root_a.rec.size + root_b.rec.size;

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

  assign insert = insert_d;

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
    result.self_a = (op_q == UF_PEEL) ? root_a.rec : self_a_q;
    result.new_root = insert_d.vertex;
    result.new_rec = insert_d.rec;
    if (op_q == UF_UNITE) begin
      result.newly_a = a_q == root_a.vertex && !root_a.rec.clustered;
      if (boundary_q) begin
        result.root_b = vertex_t'(BOUNDARY);
      end else begin
        result.root_b = root_b.vertex;
        result.root_rec_b = root_b.rec;
        result.same = same;
        result.newly_b = b_q == root_b.vertex && !root_b.rec.clustered;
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
  assign result_a = a_q;
  assign result_b = b_q;
  assign result_self_b = self_b_q;
  assign result_has_b = op_q == UF_UNITE && !boundary_q;
  assign result_finds_a = op_q == UF_UNITE || op_q == UF_CLAIM;

  assign busy = valid_q || update_q.valid || |batch_q;
endmodule
