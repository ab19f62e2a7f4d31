module sar_uf_props
  import sar_pkg::*;
#(
    parameter int unsigned VERTICES = RootRecords,
    parameter int unsigned BOUNDARY = BoundaryVertex,
    parameter int unsigned LANES = Lanes,
    parameter int unsigned TAGS = 2 ** TagWidth,
    parameter int unsigned UNITE_BOUND = 256,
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

`ifdef FORMAL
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
`endif
endmodule
