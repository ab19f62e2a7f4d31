module sar_uf_chk
  import sar_pkg::*;
#(
    parameter int unsigned RECORDS = RootRecords,
    parameter int unsigned BOUNDARY = BoundaryVertex,
    parameter int unsigned LANES = Lanes,
    parameter int unsigned SLOTS = 32,
    parameter int unsigned UNITE_BOUND = 256,
    parameter int unsigned ABORT_IDLE = 16
) (
    input logic clk,
    input logic rst_n,

    input phase_e phase,
    input logic   abort,
    input logic   clear,
    input logic   uf_idle,
    input logic   compress_enable,

    input logic [SLOTS-1:0] slot_start,
    input logic [SLOTS-1:0] slot_busy,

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
    input uf_rsp_t peel_rsp[LANES]
);

  localparam int unsigned Tags = 2 ** TagWidth;
  localparam int unsigned Sides = 2;
  localparam int unsigned RequestWidth = $bits(
      uf_op_e
  ) + 2 * VertexWidth + TagWidth + $bits(
      peel_update_t
  );

  int unsigned failures = 0;

  // open requests, by side, lane and tag
  bit open_q[Sides][LANES][Tags];
  uf_op_e open_op[Sides][LANES][Tags];
  vertex_t open_a[Sides][LANES][Tags];
  vertex_t open_b[Sides][LANES][Tags];
  int unsigned open_age[Sides][LANES][Tags];
  int unsigned open_count;
  int unsigned unite_age_max;
  logic tag_reused;
  logic stray_response;

  // shadow partition: the root each cluster must have, with its counts
  int unsigned shadow_root[RECORDS];
  int unsigned shadow_members[RECORDS];
  int unsigned shadow_defects[RECORDS];
  bit shadow_boundary[RECORDS];
  bit shadow_claim[RECORDS];
  bit shadow_clustered[RECORDS];
  logic shadow_error;
  bit suspended;
  logic flush_q;
  logic phase_changed;
  phase_e phase_q;

  // the cycle after an abort or clear, when requests may be withdrawn
  always_ff @(posedge clk) begin
    flush_q <= abort || clear;
    phase_q <= phase;
  end

  assign phase_changed = phase != phase_q;

  // handshakes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_grow_ready_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        grow_req_ready[l] |-> phase == PHASE_SEED || phase == PHASE_GROW)
    else begin
      failures++;
      $error("grow lane %0d ready in phase %s", l, phase.name());
    end

    a_peel_ready_phase :
    assert property (@(posedge clk) disable iff (!rst_n) peel_req_ready[l] |-> phase == PHASE_PEEL)
    else begin
      failures++;
      $error("peel lane %0d ready in phase %s", l, phase.name());
    end

    a_no_ready_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        abort || clear |-> !grow_req_ready[l] && !peel_req_ready[l])
    else begin
      failures++;
      $error("lane %0d ready during abort or clear", l);
    end

    logic [RequestWidth-1:0] grow_request;
    logic [RequestWidth-1:0] grow_request_q;
    logic [RequestWidth-1:0] peel_request;
    logic [RequestWidth-1:0] peel_request_q;

    assign grow_request = {
      grow_req_op[l], grow_req_a[l], grow_req_b[l], grow_req_tag[l], grow_req_peel[l]
    };
    assign peel_request = {
      peel_req_op[l], peel_req_a[l], peel_req_b[l], peel_req_tag[l], peel_req_peel[l]
    };

    // Past values are kept in registers of the checker, because Verilator takes $past of a
    // signal declared in a generate loop from another iteration.
    always_ff @(posedge clk) begin
      grow_request_q <= grow_request;
      peel_request_q <= peel_request;
    end

    a_grow_request_held :
    assert property (@(posedge clk) disable iff (!rst_n || abort || clear || flush_q)
        grow_req_valid[l] && !grow_req_ready[l] |=> phase_changed ||
        (grow_req_valid[l] && grow_request == grow_request_q))
    else begin
      failures++;
      $error("grow lane %0d request changed before it was taken", l);
    end

    a_peel_request_held :
    assert property (@(posedge clk) disable iff (!rst_n || abort || clear || flush_q)
        peel_req_valid[l] && !peel_req_ready[l] |=> phase_changed ||
        (peel_req_valid[l] && peel_request == peel_request_q))
    else begin
      failures++;
      $error("peel lane %0d request changed before it was taken", l);
    end

    a_grow_response_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        grow_rsp_valid[l]
    ) && (!grow_rsp_valid[l] || !$isunknown(
        grow_rsp_tag[l]
    )))
    else begin
      failures++;
      $error("grow lane %0d response unknown", l);
    end

    a_peel_response_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        peel_rsp_valid[l]
    ) && (!peel_rsp_valid[l] || !$isunknown(
        peel_rsp_tag[l]
    )))
    else begin
      failures++;
      $error("peel lane %0d response unknown", l);
    end

    a_one_side :
    assert property (@(posedge clk) disable iff (!rst_n) !(grow_rsp_valid[l] && peel_rsp_valid[l]))
    else begin
      failures++;
      $error("lane %0d responds on both sides", l);
    end
  end

  a_compress_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      compress_enable == (phase == PHASE_SEED || phase == PHASE_GROW))
  else begin
    failures++;
    $error("compression enabled in phase %s", phase.name());
  end

  a_slot_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_start & slot_busy) == '0)
  else begin
    failures++;
    $error("a find slot started while busy");
  end

  a_idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || suspended) uf_idle |-> open_count == 0)
  else begin
    failures++;
    $error("uf_idle with %0d requests open", open_count);
  end

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> ##[0:ABORT_IDLE] uf_idle)
  else begin
    failures++;
    $error("not idle %0d cycles after an abort", ABORT_IDLE);
  end

  a_no_response_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |=> !(|grow_rsp_valid) && !(|peel_rsp_valid))
  else begin
    failures++;
    $error("response after an abort");
  end

  a_unite_bound :
  assert property (@(posedge clk) disable iff (!rst_n) unite_age_max <= UNITE_BOUND)
  else begin
    failures++;
    $error("a unite open for %0d cycles", unite_age_max);
  end

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_reused)
  else begin
    failures++;
    $error("request with a tag that is still open");
  end

  a_response_open :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_response)
  else begin
    failures++;
    $error("response to no open request");
  end

  a_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_error)
  else begin
    failures++;
    $error("root table departs from the shadow partition");
  end

  // shadow bookkeeping
  function automatic int unsigned expected_root(vertex_t vertex);
    return shadow_root[vertex];
  endfunction

  function automatic void shadow_reset();
    for (int v = 0; v < RECORDS; v++) begin
      shadow_root[v] = v;
      shadow_members[v] = 1;
      shadow_defects[v] = 0;
      shadow_boundary[v] = 1'b0;
      shadow_claim[v] = 1'b0;
      shadow_clustered[v] = 1'b0;
    end
  endfunction

  function automatic bit root_matches(vertex_t root, uf_rec_t rec, int unsigned expected);
    return 32'(root) == expected && 32'(rec.parent) == expected && 32'(rec.size) ==
        shadow_members[expected] && rec.parity == shadow_defects[expected][0] &&
        rec.boundary == shadow_boundary[expected];
  endfunction

  function automatic bit check_and_apply(uf_op_e op, vertex_t a, vertex_t b, uf_rsp_t rsp);
    int unsigned ra;
    int unsigned rb;
    int unsigned winner;
    int unsigned loser;
    bit ok;

    ra = expected_root(a);
    ok = root_matches(rsp.root_a, rsp.root_rec_a, ra) || op == UF_PEEL;
    unique case (op)
      UF_UNITE: begin
        if (32'(b) == BOUNDARY) begin
          shadow_boundary[ra] = 1'b1;
          ok = ok && rsp.new_root == rsp.root_a && rsp.new_rec.boundary;
        end else begin
          rb = expected_root(b);
          ok = ok && root_matches(rsp.root_b, rsp.root_rec_b, rb) && rsp.same == (ra == rb);
          if (ra != rb) begin
            if (shadow_members[ra] > shadow_members[rb] ||
                (shadow_members[ra] == shadow_members[rb] && ra < rb)) begin
              winner = ra;
              loser  = rb;
            end else begin
              winner = rb;
              loser  = ra;
            end
            for (int v = 0; v < RECORDS; v++) begin
              if (shadow_root[v] == loser) begin
                shadow_root[v] = winner;
              end
            end
            shadow_members[winner] += shadow_members[loser];
            shadow_defects[winner] += shadow_defects[loser];
            shadow_boundary[winner] = shadow_boundary[winner] | shadow_boundary[loser];
            ok = ok && root_matches(rsp.new_root, rsp.new_rec, winner);
          end
          shadow_clustered[b] = 1'b1;
        end
        shadow_clustered[a] = 1'b1;
      end
      UF_SEED: begin
        ok = ok && ra == 32'(a) && shadow_members[ra] == 1 && !shadow_clustered[a];
        shadow_defects[ra] += 1;
        shadow_clustered[a] = 1'b1;
        ok = ok && root_matches(rsp.new_root, rsp.new_rec, ra);
      end
      UF_CLAIM: begin
        ok = ok && rsp.was_claimed == shadow_claim[ra];
        shadow_claim[ra] = 1'b1;
      end
      default: ;
    endcase
    return ok;
  endfunction

  // one cycle of the shadow, in the order responses, requests, ages, abort and clear
  task automatic shadow_step();
    uf_op_e op;
    tag_t tag;
    logic valid;
    uf_rsp_t rsp;

    tag_reused = 1'b0;
    stray_response = 1'b0;
    shadow_error = 1'b0;
    if (!rst_n) begin
      for (int s = 0; s < Sides; s++) begin
        for (int l = 0; l < LANES; l++) begin
          for (int t = 0; t < Tags; t++) begin
            open_q[s][l][t] = 1'b0;
          end
        end
      end
      open_count = 0;
      unite_age_max = 0;
      suspended = 1'b0;
      shadow_reset();
    end else begin
      // Finds go ahead of commits in one cycle, because a find answers from the table as it was
      // before the commit that is answered with it.
      for (int pass = 0; pass < 2; pass++) begin
        for (int s = 0; s < Sides; s++) begin
          for (int l = 0; l < LANES; l++) begin
            valid = (s == 0) ? grow_rsp_valid[l] : peel_rsp_valid[l];
            tag   = (s == 0) ? grow_rsp_tag[l] : peel_rsp_tag[l];
            rsp   = (s == 0) ? grow_rsp[l] : peel_rsp[l];
            if (valid === 1'b1) begin
              if (!open_q[s][l][tag]) begin
                stray_response = stray_response | (pass == 0);
              end else if ((open_op[s][l][tag] == UF_FIND) == (pass == 0)) begin
                op = open_op[s][l][tag];
                if (!suspended && !check_and_apply(
                        op, open_a[s][l][tag], open_b[s][l][tag], rsp
                    )) begin
                  shadow_error = 1'b1;
                end
                open_q[s][l][tag] = 1'b0;
                open_count--;
              end
            end
          end
        end
      end

      // taken requests
      for (int l = 0; l < LANES; l++) begin
        if (grow_req_valid[l] && grow_req_ready[l]) begin
          tag_reused = tag_reused | open_q[0][l][grow_req_tag[l]];
          open_q[0][l][grow_req_tag[l]] = 1'b1;
          open_op[0][l][grow_req_tag[l]] = grow_req_op[l];
          open_a[0][l][grow_req_tag[l]] = grow_req_a[l];
          open_b[0][l][grow_req_tag[l]] = grow_req_b[l];
          open_age[0][l][grow_req_tag[l]] = 0;
          open_count++;
        end
        if (peel_req_valid[l] && peel_req_ready[l]) begin
          tag_reused = tag_reused | open_q[1][l][peel_req_tag[l]];
          open_q[1][l][peel_req_tag[l]] = 1'b1;
          open_op[1][l][peel_req_tag[l]] = peel_req_op[l];
          open_a[1][l][peel_req_tag[l]] = peel_req_a[l];
          open_b[1][l][peel_req_tag[l]] = peel_req_b[l];
          open_age[1][l][peel_req_tag[l]] = 0;
          open_count++;
        end
      end

      // ages of open unites
      unite_age_max = 0;
      for (int s = 0; s < Sides; s++) begin
        for (int l = 0; l < LANES; l++) begin
          for (int t = 0; t < Tags; t++) begin
            if (open_q[s][l][t]) begin
              open_age[s][l][t]++;
              if (open_op[s][l][t] == UF_UNITE && open_age[s][l][t] > unite_age_max) begin
                unite_age_max = open_age[s][l][t];
              end
            end
          end
        end
      end

      // An abort drops the open requests, and the table is unknown until the clear.
      if (abort) begin
        for (int s = 0; s < Sides; s++) begin
          for (int l = 0; l < LANES; l++) begin
            for (int t = 0; t < Tags; t++) begin
              open_q[s][l][t] = 1'b0;
            end
          end
        end
        open_count = 0;
        suspended  = 1'b1;
      end
      if (clear) begin
        shadow_reset();
        suspended = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    shadow_step();
  end
endmodule
