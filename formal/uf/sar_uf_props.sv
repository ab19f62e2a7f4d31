module sar_uf_props
  import sar_pkg::*;
  import sar_uf_pkg::*;
#(
    parameter int unsigned VERTICES = RootRecords,
    parameter int unsigned BOUNDARY = BoundaryVertex,
    parameter int unsigned LANES = Lanes,
    parameter int unsigned TAGS = 2 ** TagWidth,
    parameter int unsigned UNITE_BOUND = 256,
    parameter int unsigned CONTEXTS = 4 * Lanes,
    parameter int unsigned BUFFER_DEPTH = 12,
    localparam int unsigned Slots = 2 * CONTEXTS,
    localparam int unsigned TagIndexWidth = (TAGS > 1) ? $clog2(TAGS) : 1,
    localparam int unsigned AgeWidth = $clog2(UNITE_BOUND + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic clear,

    input logic [LANES-1:0] grow_req_valid,
    input logic [LANES-1:0] grow_req_ready,
    input uf_op_e grow_req_op[LANES],
    input vertex_t grow_req_a[LANES],
    input vertex_t grow_req_b[LANES],
    input tag_t grow_req_tag[LANES],
    input peel_update_t grow_req_peel[LANES],
    input logic [LANES-1:0] grow_rsp_valid,
    input tag_t grow_rsp_tag[LANES],
    input uf_rsp_t grow_rsp[LANES],

    input logic [LANES-1:0] peel_req_valid,
    input logic [LANES-1:0] peel_req_ready,
    input uf_op_e peel_req_op[LANES],
    input vertex_t peel_req_a[LANES],
    input vertex_t peel_req_b[LANES],
    input tag_t peel_req_tag[LANES],
    input peel_update_t peel_req_peel[LANES],
    input logic [LANES-1:0] peel_rsp_valid,
    input tag_t peel_rsp_tag[LANES],
    input uf_rsp_t peel_rsp[LANES],

    // root-table state that the hazard covers watch
    input logic [CONTEXTS-1:0] context_ready,
    input uf_op_e context_op[CONTEXTS],
    input logic [CONTEXTS-1:0] context_boundary,
    input logic [CONTEXTS-1:0] commit_select,
    input logic [Slots-1:0] slot_start,
    input logic [Slots-1:0] slot_done,
    input logic [Slots-1:0] slot_result_valid,
    input vertex_t slot_vertex[Slots],
    input held_t slot_held[Slots],
    input uf_update_t commit_update,
    input logic [BUFFER_DEPTH-1:0] buffer_valid,
    input vertex_t buffer_vertex[BUFFER_DEPTH],
    input logic write_valid,
    input logic write_pair,
    input logic [BUFFER_DEPTH-1:0] write_a_hit,
    input logic [BUFFER_DEPTH-1:0] write_b_hit,

    output logic [TAGS-1:0] tag_open[LANES],
    output logic response_stray,
    output logic unite_late
);

  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [TagIndexWidth-1:0] index_t;

  // abstract partition: every record, with its parent pointing straight at its root
  uf_rec_t model_q[VERTICES];
  uf_rec_t model_d[VERTICES];
  logic suspended_q;

  // open requests by lane and tag
  logic [TAGS-1:0] open_q[LANES];
  logic [TAGS-1:0] open_d[LANES];
  logic [TAGS-1:0] peel_side_q[LANES];
  uf_op_e op_q[LANES][TAGS];
  vertex_t a_q[LANES][TAGS];
  vertex_t b_q[LANES][TAGS];
  peel_update_t update_q[LANES][TAGS];
  age_t age_q[LANES][TAGS];

  // findings of this cycle
  logic stray_response;
  logic root_error;
  logic merge_error;
  logic flag_error;
  logic self_error;
  logic late;

  // peel updates answered in this cycle
  logic peel_update;

  // claims answered in this cycle, with the root they claimed
  logic [LANES-1:0] claim_valid;
  int unsigned claim_root[LANES];

  function automatic int unsigned slot(vertex_t vertex);
    return (vertex < vertex_t'(VERTICES)) ? int'(vertex) : 0;
  endfunction

  function automatic uf_rec_t fresh(vertex_t vertex);
    uf_rec_t rec;
    rec = '0;
    rec.parent = vertex;
    rec.size = size_t'(1);
    return rec;
  endfunction

  // one cycle of the model: finds see the table before the commits answered in the same cycle
  always_comb begin
    logic valid;
    logic side;
    tag_t tag;
    uf_rsp_t rsp;
    index_t index;
    uf_op_e op;
    vertex_t a;
    vertex_t b;
    peel_update_t update;
    int unsigned root_a;
    int unsigned root_b;
    int unsigned winner;
    int unsigned loser;
    uf_rec_t expected;

    model_d = model_q;
    open_d = open_q;
    expected = '0;
    winner = 0;
    loser = 0;
    stray_response = 1'b0;
    root_error = 1'b0;
    merge_error = 1'b0;
    flag_error = 1'b0;
    self_error = 1'b0;
    claim_valid = '0;
    peel_update = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      claim_root[l] = 0;
    end

    for (int pass = 0; pass < 2; pass++) begin
      for (int l = 0; l < LANES; l++) begin
        side = peel_rsp_valid[l];
        valid = grow_rsp_valid[l] || peel_rsp_valid[l];
        tag = side ? peel_rsp_tag[l] : grow_rsp_tag[l];
        rsp = side ? peel_rsp[l] : grow_rsp[l];
        index = index_t'(tag);
        op = op_q[l][index];
        a = a_q[l][index];
        b = b_q[l][index];
        update = update_q[l][index];
        root_a = slot(model_d[slot(a)].parent);
        root_b = slot(model_d[slot(b)].parent);

        if (valid && pass == 0 &&
            (32'(tag) >= TAGS || !open_q[l][index] || peel_side_q[l][index] != side)) begin
          stray_response = 1'b1;
        end

        if (valid && 32'(tag) < TAGS && open_q[l][index] && peel_side_q[l][index] == side &&
            ((op == UF_FIND) == (pass == 0))) begin
          open_d[l][index] = 1'b0;

          if (!suspended_q) begin
            // the root of a, as every operation but a peel update sees it
            if (op != UF_PEEL &&
                (32'(rsp.root_a) != root_a || rsp.root_rec_a != model_d[root_a])) begin
              root_error = 1'b1;
            end

            case (op)
              UF_FIND: begin
                if (32'(rsp.self_a.parent) >= VERTICES || model_d[slot(
                        rsp.self_a.parent
                    )].parent != model_d[slot(
                        a
                    )].parent) begin
                  self_error = 1'b1;
                end
              end

              UF_UNITE: begin
                if (rsp.newly_a != (root_a == 32'(a) && !model_d[root_a].clustered)) begin
                  flag_error = 1'b1;
                end

                if (32'(b) == BOUNDARY) begin
                  expected = model_d[root_a];
                  expected.boundary = 1'b1;
                  expected.clustered = 1'b1;
                  if (32'(rsp.root_b) != BOUNDARY || rsp.same || rsp.newly_b) begin
                    flag_error = 1'b1;
                  end
                  if (32'(rsp.new_root) != root_a || rsp.new_rec != expected) begin
                    merge_error = 1'b1;
                  end
                  model_d[root_a] = expected;
                end else begin
                  if (32'(rsp.root_b) != root_b || rsp.root_rec_b != model_d[root_b] ||
                      rsp.same != (root_a == root_b)) begin
                    root_error = 1'b1;
                  end
                  if (rsp.newly_b != (root_b == 32'(b) && !model_d[root_b].clustered)) begin
                    flag_error = 1'b1;
                  end

                  if (root_a == root_b) begin
                    expected = model_d[root_a];
                    expected.clustered = 1'b1;
                    if (32'(rsp.new_root) != root_a || rsp.new_rec != expected) begin
                      merge_error = 1'b1;
                    end
                    model_d[root_a] = expected;
                  end else begin
                    // union by size, then the lower vertex
                    if (model_d[root_a].size > model_d[root_b].size ||
                        (model_d[root_a].size == model_d[root_b].size && root_a < root_b)) begin
                      winner = root_a;
                      loser  = root_b;
                    end else begin
                      winner = root_b;
                      loser  = root_a;
                    end
                    expected = model_d[winner];
                    expected.size = model_d[root_a].size + model_d[root_b].size;
                    expected.parity = model_d[root_a].parity ^ model_d[root_b].parity;
                    expected.boundary = model_d[root_a].boundary | model_d[root_b].boundary;
                    expected.clustered = 1'b1;
                    if (32'(rsp.new_root) != winner || rsp.new_rec != expected) begin
                      merge_error = 1'b1;
                    end
                    model_d[winner] = expected;
                    model_d[loser].clustered = 1'b1;
                    for (int v = 0; v < VERTICES; v++) begin
                      if (32'(model_d[v].parent) == loser) begin
                        model_d[v].parent = vertex_t'(winner);
                      end
                    end
                  end
                end
              end

              UF_SEED: begin
                expected = model_d[root_a];
                expected.parity = 1'b1;
                expected.clustered = 1'b1;
                expected.defect = 1'b1;
                if (32'(rsp.new_root) != root_a || rsp.new_rec != expected) begin
                  merge_error = 1'b1;
                end
                model_d[root_a] = expected;
              end

              UF_CLAIM: begin
                claim_valid[l] = 1'b1;
                claim_root[l] = root_a;
                expected = model_d[root_a];
                expected.claim = 1'b1;
                if (rsp.was_claimed != model_d[root_a].claim) begin
                  flag_error = 1'b1;
                end
                if (32'(rsp.new_root) != root_a || rsp.new_rec != expected) begin
                  merge_error = 1'b1;
                end
                model_d[root_a] = expected;
              end

              default: begin
                peel_update = 1'b1;
                // a peel update changes a's own record; fields a non-root keeps stale are not
                // compared
                expected = model_d[slot(a)];
                if (rsp.self_a.reached != expected.reached ||
                    rsp.self_a.residual != expected.residual ||
                    rsp.self_a.defect != expected.defect ||
                    rsp.self_a.clustered != expected.clustered ||
                    32'(rsp.self_a.parent) >= VERTICES ||
                    model_d[slot(
                        rsp.self_a.parent
                    )].parent != expected.parent) begin
                  self_error = 1'b1;
                end
                expected.reached  = expected.reached | update.set_reached;
                expected.residual = expected.residual ^ update.toggle_residual;
                if (rsp.new_root != a || rsp.new_rec.reached != expected.reached ||
                    rsp.new_rec.residual != expected.residual) begin
                  merge_error = 1'b1;
                end
                model_d[slot(a)] = expected;
              end
            endcase
          end
        end
      end
    end
  end

  // unites still open when their bound has run out
  always_comb begin
    late = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < TAGS; t++) begin
        if (open_q[l][t] && open_d[l][t] && op_q[l][t] == UF_UNITE &&
            32'(age_q[l][t]) >= UNITE_BOUND) begin
          late = 1'b1;
        end
      end
    end
  end

  assign tag_open = open_q;
  assign response_stray = stray_response;
  assign unite_late = late;

  // An abort drops every open request, and the table is unknown until the clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      suspended_q <= 1'b0;
      for (int v = 0; v < VERTICES; v++) begin
        model_q[v] <= fresh(vertex_t'(v));
      end
    end else if (clear) begin
      suspended_q <= 1'b0;
      for (int v = 0; v < VERTICES; v++) begin
        model_q[v] <= fresh(vertex_t'(v));
      end
    end else begin
      suspended_q <= suspended_q || abort;
      model_q <= model_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        open_q[l] <= '0;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int t = 0; t < TAGS; t++) begin
          if (abort) begin
            open_q[l][t] <= 1'b0;
          end else if (grow_req_valid[l] && grow_req_ready[l] && 32'(grow_req_tag[l]) == t) begin
            open_q[l][t] <= 1'b1;
          end else if (peel_req_valid[l] && peel_req_ready[l] && 32'(peel_req_tag[l]) == t) begin
            open_q[l][t] <= 1'b1;
          end else begin
            open_q[l][t] <= open_d[l][t];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < TAGS; t++) begin
        if (grow_req_valid[l] && grow_req_ready[l] && 32'(grow_req_tag[l]) == t) begin
          peel_side_q[l][t] <= 1'b0;
          op_q[l][t] <= grow_req_op[l];
          a_q[l][t] <= grow_req_a[l];
          b_q[l][t] <= grow_req_b[l];
          update_q[l][t] <= grow_req_peel[l];
          age_q[l][t] <= age_t'(1);
        end else if (peel_req_valid[l] && peel_req_ready[l] && 32'(peel_req_tag[l]) == t) begin
          peel_side_q[l][t] <= 1'b1;
          op_q[l][t] <= peel_req_op[l];
          a_q[l][t] <= peel_req_a[l];
          b_q[l][t] <= peel_req_b[l];
          update_q[l][t] <= peel_req_peel[l];
          age_q[l][t] <= age_t'(1);
        end else if (32'(age_q[l][t]) <= UNITE_BOUND) begin
          age_q[l][t] <= age_q[l][t] + 1'b1;
        end
      end
    end
  end

  // Hazards the partition depends on. Each is a cover, so that the proofs show they meet it.
  localparam int unsigned PerLane = CONTEXTS / LANES;

  logic [Slots-1:0] done_q;
  logic [Slots-1:0] result_q;
  logic [Slots-1:0] hit_root_q;
  logic [Slots-1:0] follow;
  logic [CONTEXTS-1:0] followed_q;
  vertex_t stale_q[CONTEXTS];
  logic [CONTEXTS-1:0] selected_q;
  logic stale_follow;
  logic stale_commit;
  logic forward_both;
  logic forward_both_commit;
  logic same_root_one_cycle;
  logic claim_during_find;
  logic claim_during_path_find;

  // A done slot whose root the union broadcast this cycle links moves to the winner.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      follow[s] = slot_done[s] && commit_update.valid && commit_update.linked &&
          slot_vertex[s] == commit_update.loser && slot_held[s].vertex != slot_vertex[s];
    end
  end

  // Slot flags: the root came from a forwarding-buffer hit, that is the slot became done
  // without a bank result in the cycle before. Context flags: a root of the unfinished unite
  // was linked under another root while the unite held it.
  always_ff @(posedge clk) begin
    if (!rst_n || abort || clear) begin
      done_q <= '0;
      result_q <= '0;
      hit_root_q <= '0;
      followed_q <= '0;
      selected_q <= '0;
    end else begin
      done_q <= slot_done;
      result_q <= slot_result_valid;
      selected_q <= commit_select;
      for (int s = 0; s < Slots; s++) begin
        if (slot_start[s]) begin
          hit_root_q[s] <= 1'b0;
        end else if (slot_done[s] && !done_q[s]) begin
          hit_root_q[s] <= !result_q[s];
        end
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (slot_start[2*c]) begin
          followed_q[c] <= 1'b0;
        end else if ((follow[2*c] || follow[2*c+1]) && context_op[c] == UF_UNITE &&
                     !context_boundary[c]) begin
          followed_q[c] <= 1'b1;
          stale_q[c] <= commit_update.loser;
        end
      end
    end
  end

  always_comb begin
    logic present;
    logic share;

    // a: an unfinished unite of two roots follows one of them that another unite links, and
    // commits once the forwarding entry of that root has left the buffer
    stale_follow = 1'b0;
    stale_commit = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if ((follow[2*c] || follow[2*c+1]) && context_op[c] == UF_UNITE && !context_boundary[c]) begin
        stale_follow = 1'b1;
      end
      present = 1'b0;
      for (int i = 0; i < BUFFER_DEPTH; i++) begin
        if (buffer_valid[i] && buffer_vertex[i] == stale_q[c]) begin
          present = 1'b1;
        end
      end
      if (selected_q[c] && followed_q[c] && context_op[c] == UF_UNITE && !present) begin
        stale_commit = 1'b1;
      end
    end

    // b: two different roots of one unite found through the forwarding buffer, and both roots
    // with an entry when the unite commits
    forward_both = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (context_ready[c] && context_op[c] == UF_UNITE && !context_boundary[c] &&
          hit_root_q[2*c] && hit_root_q[2*c+1] &&
          slot_held[2*c].vertex != slot_held[2*c+1].vertex) begin
        forward_both = 1'b1;
      end
    end
    forward_both_commit = write_valid && write_pair && |write_a_hit && |write_b_hit;

    // c: unites of two lanes ready in one cycle on a shared root, each of them a union of two
    // roots or a boundary unite
    same_root_one_cycle = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      for (int d = 0; d < CONTEXTS; d++) begin
        share = slot_held[2*c].vertex == slot_held[2*d].vertex ||
            (!context_boundary[d] && slot_held[2*c].vertex == slot_held[2*d+1].vertex) ||
            (!context_boundary[c] && slot_held[2*c+1].vertex == slot_held[2*d].vertex) ||
            (!context_boundary[c] && !context_boundary[d] &&
             slot_held[2*c+1].vertex == slot_held[2*d+1].vertex);
        if (c / PerLane < d / PerLane && context_ready[c] && context_ready[d] &&
            context_op[c] == UF_UNITE && context_op[d] == UF_UNITE && share &&
            (context_boundary[c] || slot_held[2*c].vertex != slot_held[2*c+1].vertex) &&
            (context_boundary[d] || slot_held[2*d].vertex != slot_held[2*d+1].vertex)) begin
          same_root_one_cycle = 1'b1;
        end
      end
    end

    // e: a claim answered while a find on the claimed cluster is open and answers later, also
    // with a find that starts below the root
    claim_during_find = 1'b0;
    claim_during_path_find = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      for (int m = 0; m < LANES; m++) begin
        for (int t = 0; t < TAGS; t++) begin
          if (claim_valid[l] && !suspended_q && open_q[m][t] && open_d[m][t] &&
              op_q[m][t] == UF_FIND && peel_side_q[m][t] &&
              32'(model_q[slot(a_q[m][t])].parent) == claim_root[l]) begin
            claim_during_find = 1'b1;
            if (32'(a_q[m][t]) != claim_root[l]) begin
              claim_during_path_find = 1'b1;
            end
          end
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      c_stale_follow : cover (stale_follow);
      c_stale_root : cover (stale_commit);
      c_forward_both : cover (forward_both);
      c_forward_both_commit : cover (forward_both_commit);
      c_same_root_one_cycle : cover (same_root_one_cycle);
      c_claim_during_find : cover (claim_during_find);
      c_claim_during_path_find : cover (claim_during_path_find);
      c_peel_update : cover (peel_update);
    end
  end

  always_comb begin
    if (rst_n) begin
      f_root : assert (!root_error);
      f_merge : assert (!merge_error);
      f_flags : assert (!flag_error);
      f_self : assert (!self_error);
    end
  end
`else
  a_root :
  assert property (@(posedge clk) disable iff (!rst_n) !root_error)
  else $error("root or root record departs from the abstract partition");

  a_merge :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_error)
  else $error("result record is not the merge of exactly the two roots");

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n) !flag_error)
  else $error("newly, same or was_claimed departs from the abstract partition");

  a_self :
  assert property (@(posedge clk) disable iff (!rst_n) !self_error)
  else $error("own record outside the cluster of its vertex");

  c_stale_follow :
  cover property (@(posedge clk) disable iff (!rst_n) stale_follow);

  c_stale_root :
  cover property (@(posedge clk) disable iff (!rst_n) stale_commit);

  c_forward_both :
  cover property (@(posedge clk) disable iff (!rst_n) forward_both);

  c_forward_both_commit :
  cover property (@(posedge clk) disable iff (!rst_n) forward_both_commit);

  c_same_root_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) same_root_one_cycle);

  c_claim_during_find :
  cover property (@(posedge clk) disable iff (!rst_n) claim_during_find);

  c_claim_during_path_find :
  cover property (@(posedge clk) disable iff (!rst_n) claim_during_path_find);

  c_peel_update :
  cover property (@(posedge clk) disable iff (!rst_n) peel_update);

  // how often the bench meets each hazard
  int unsigned cover_hits[8];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover_hits[0] <= cover_hits[0] + 32'(stale_follow);
      cover_hits[1] <= cover_hits[1] + 32'(stale_commit);
      cover_hits[2] <= cover_hits[2] + 32'(forward_both);
      cover_hits[3] <= cover_hits[3] + 32'(forward_both_commit);
      cover_hits[4] <= cover_hits[4] + 32'(same_root_one_cycle);
      cover_hits[5] <= cover_hits[5] + 32'(claim_during_find);
      cover_hits[6] <= cover_hits[6] + 32'(claim_during_path_find);
      cover_hits[7] <= cover_hits[7] + 32'(peel_update);
    end
  end

  initial begin
    for (int i = 0; i < 8; i++) begin
      cover_hits[i] = 0;
    end
  end

  final begin
    $display("sar_uf_props: hazard cycles: stale follow %0d, stale root %0d", cover_hits[0],
             cover_hits[1]);
    $display("sar_uf_props: hazard cycles: forward both %0d, at commit %0d, same root %0d",
             cover_hits[2], cover_hits[3], cover_hits[4]);
    $display("sar_uf_props: hazard cycles: claim during find %0d, path find %0d, peel update %0d",
             cover_hits[5], cover_hits[6], cover_hits[7]);
  end
`endif
endmodule
