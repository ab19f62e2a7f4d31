module sar_uf
  import sar_pkg::*;
  import sar_uf_pkg::*;
#(
    parameter int unsigned RECORDS = RootRecords,
    parameter int unsigned BOUNDARY = BoundaryVertex,
    parameter int unsigned LANES = Lanes,
    parameter int unsigned BANKS = Banks,
    parameter int unsigned LANE_CONTEXTS = 4,
    parameter int unsigned BUFFER_DEPTH = 12,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned URGENT_FREE = 6
) (
    input logic clk,
    input logic rst_n,
    sar_ctrl_if.uf ctrl,
    sar_uf_if.server grow_lanes,
    sar_uf_if.server peel_lanes
);

  localparam int unsigned ContextCount = LANES * LANE_CONTEXTS;
  localparam int unsigned Slots = 2 * ContextCount;
  localparam int unsigned BankDepth = (RECORDS + BANKS - 1) / BANKS;
  localparam int unsigned SlotIndexWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned LaneWidth = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned IndexWidth = (BUFFER_DEPTH > 1) ? $clog2(BUFFER_DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned Candidates = 2 * LANES;

  function automatic int unsigned bank_of(vertex_t vertex);
    return 32'(vertex) & (BANKS - 1);
  endfunction

  logic grow_active;
  logic peel_active;
  logic compress_enable;
  logic flush;

  // lanes
  logic [LANES-1:0] lane_valid;
  uf_op_e lane_op[LANES];
  vertex_t lane_a[LANES];
  vertex_t lane_b[LANES];
  tag_t lane_tag[LANES];
  peel_update_t lane_peel[LANES];
  logic [LANES-1:0] lane_ready;
  logic [ContextCount-1:0] allocate;

  // contexts
  context_state_e context_q[ContextCount];
  uf_op_e op_q[ContextCount];
  vertex_t a_q[ContextCount];
  vertex_t b_q[ContextCount];
  logic [ContextCount-1:0] boundary_q;
  tag_t tag_q[ContextCount];
  logic [ContextCount-1:0] peel_side_q;
  peel_update_t peel_q[ContextCount];
  logic [ContextCount-1:0] context_free;
  logic [ContextCount-1:0] context_busy;
  logic [ContextCount-1:0] context_ready;
  logic [ContextCount-1:0] finds_done;
  logic [ContextCount-1:0] respond_pick;
  logic [ContextCount-1:0] commit_select;
  logic [ContextCount-1:0] finish;

  // slots, two per context
  logic [Slots-1:0] slot_start;
  vertex_t slot_start_vertex[Slots];
  logic [Slots-1:0] slot_own;
  logic [Slots-1:0] slot_busy;
  logic [Slots-1:0] slot_request;
  vertex_t slot_vertex[Slots];
  logic [Slots-1:0] slot_done;
  held_t slot_held[Slots];
  logic [BUFFER_DEPTH-1:0] slot_hit[Slots];
  uf_rec_t slot_self[Slots];
  logic [Slots-1:0] slot_grant;
  logic [Slots-1:0] slot_result_valid;
  uf_rec_t slot_result_rec[Slots];
  held_t root_a[ContextCount];
  held_t root_b[ContextCount];
  uf_rec_t self_a[ContextCount];
  uf_rec_t self_b[ContextCount];
  logic [BUFFER_DEPTH-1:0] hit_a[ContextCount];
  logic [BUFFER_DEPTH-1:0] hit_b[ContextCount];

  // forwarding buffer
  logic [BUFFER_DEPTH-1:0] buffer_valid;
  logic [BUFFER_DEPTH-1:0] buffer_entry_free;
  vertex_t buffer_vertex[BUFFER_DEPTH];
  uf_rec_t buffer_rec[BUFFER_DEPTH];
  logic [BUFFER_DEPTH-1:0] buffer_root;
  logic [BUFFER_DEPTH-1:0] buffer_updated;
  logic [BUFFER_DEPTH-1:0] buffer_written;
  logic [BANKS-1:0] writeback_request;
  logic [IndexWidth-1:0] writeback_index[BANKS];
  vertex_t writeback_vertex[BANKS];
  uf_rec_t writeback_rec[BANKS];
  logic writeback_urgent;
  logic [BANKS-1:0] writeback_issue;
  logic [BANKS-1:0] writeback_done;
  logic [IndexWidth-1:0] writeback_done_index[BANKS];
  logic [CountWidth-1:0] buffer_free;
  logic buffer_busy;

  // banks
  logic [Slots-1:0] bank_request[BANKS];
  logic [Slots-1:0] bank_grant[BANKS];
  logic [BANKS-1:0] bank_result_valid;
  logic [SlotIndexWidth-1:0] bank_result_slot[BANKS];
  uf_rec_t bank_result_rec[BANKS];
  logic [BANKS-1:0] bank_busy;
  logic [BANKS-1:0] compress_push;
  vertex_t compress_vertex[BANKS];
  uf_rec_t compress_rec[BANKS];

  // commit
  logic write_valid;
  logic write_pair;
  held_t write_a;
  held_t write_b;
  logic [BUFFER_DEPTH-1:0] write_a_held;
  logic write_a_winner;
  logic write_a_loser;
  logic [BUFFER_DEPTH-1:0] write_b_held;
  logic write_b_winner;
  logic write_b_loser;
  logic write_b_wins;
  uf_update_t update;
  logic commit_valid;
  logic [LaneWidth-1:0] commit_lane;
  logic commit_peel_side;
  tag_t commit_tag;
  uf_rsp_t commit_rsp;
  vertex_t commit_a;
  vertex_t commit_b;
  uf_rec_t commit_self_b;
  logic commit_has_b;
  logic commit_finds_a;
  logic commit_busy;
  logic self_a_off_root;
  logic self_b_off_root;

  // responses
  logic [LANES-1:0] rsp_valid_q;
  logic [LANES-1:0] rsp_peel_q;
  tag_t rsp_tag_q[LANES];
  uf_rsp_t rsp_q[LANES];

  // compression candidates, operands a and b of each lane
  logic [Candidates-1:0] candidate_valid_q;
  vertex_t candidate_vertex_q[Candidates];
  uf_rec_t candidate_rec_q[Candidates];

  // phase
  assign grow_active = ctrl.phase == PHASE_SEED || ctrl.phase == PHASE_GROW;
  assign peel_active = ctrl.phase == PHASE_PEEL;
  assign compress_enable = grow_active;
  assign flush = ctrl.abort || ctrl.clear;

  // lane requests
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (peel_active) begin
        lane_valid[l] = peel_lanes.req_valid[l];
        lane_op[l] = peel_lanes.req_op[l];
        lane_a[l] = peel_lanes.req_a[l];
        lane_b[l] = peel_lanes.req_b[l];
        lane_tag[l] = peel_lanes.req_tag[l];
        lane_peel[l] = peel_lanes.req_peel[l];
      end else begin
        lane_valid[l] = grow_active && grow_lanes.req_valid[l];
        lane_op[l] = grow_lanes.req_op[l];
        lane_a[l] = grow_lanes.req_a[l];
        lane_b[l] = grow_lanes.req_b[l];
        lane_tag[l] = grow_lanes.req_tag[l];
        lane_peel[l] = grow_lanes.req_peel[l];
      end
      lane_ready[l] = (grow_active || peel_active) && !flush &&
          |context_free[l*LANE_CONTEXTS+:LANE_CONTEXTS];
      grow_lanes.req_ready[l] = grow_active && lane_ready[l];
      peel_lanes.req_ready[l] = peel_active && lane_ready[l];
    end
  end

  // lowest free context of each lane
  always_comb begin
    logic found;
    allocate = '0;
    for (int l = 0; l < LANES; l++) begin
      found = 1'b0;
      for (int k = 0; k < LANE_CONTEXTS; k++) begin
        if (context_free[l*LANE_CONTEXTS+k] && !found) begin
          allocate[l*LANE_CONTEXTS+k] = lane_valid[l] && lane_ready[l];
          found = 1'b1;
        end
      end
    end
  end

  // contexts
  for (genvar c = 0; c < ContextCount; c++) begin : g_context
    localparam int unsigned Lane = c / LANE_CONTEXTS;

    logic use_b;

    assign use_b = op_q[c] == UF_UNITE && !boundary_q[c];
    assign context_free[c] = context_q[c] == CONTEXT_FREE;
    assign context_busy[c] = context_q[c] != CONTEXT_FREE;
    assign context_ready[c] = context_q[c] == CONTEXT_READY;
    assign finds_done[c] = slot_done[2*c] && (!use_b || slot_done[2*c+1]);
    assign finish[c] = commit_select[c] || respond_pick[c];

    assign slot_start[2*c] = allocate[c];
    assign slot_start_vertex[2*c] = lane_a[Lane];
    assign slot_own[2*c] = lane_op[Lane] == UF_PEEL;
    assign slot_start[2*c+1] = allocate[c] && lane_op[Lane] == UF_UNITE &&
        32'(lane_b[Lane]) != BOUNDARY;
    assign slot_start_vertex[2*c+1] = lane_b[Lane];
    assign slot_own[2*c+1] = 1'b0;

    assign root_a[c] = slot_held[2*c];
    assign root_b[c] = slot_held[2*c+1];
    assign self_a[c] = slot_self[2*c];
    assign self_b[c] = slot_self[2*c+1];
    assign hit_a[c] = slot_hit[2*c];
    assign hit_b[c] = slot_hit[2*c+1];

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        context_q[c] <= CONTEXT_FREE;
      end else if (allocate[c]) begin
        context_q[c] <= CONTEXT_FIND;
      end else if (finish[c]) begin
        context_q[c] <= CONTEXT_FREE;
      end else if (context_q[c] == CONTEXT_FIND && finds_done[c]) begin
        context_q[c] <= (op_q[c] == UF_FIND) ? CONTEXT_RESPOND : CONTEXT_READY;
      end
    end

    // A free context follows its lane's request, so that the late allocation only moves the
    // state. Nothing reads the fields of a free context.
    always_ff @(posedge clk) begin
      if (context_free[c]) begin
        op_q[c] <= lane_op[Lane];
        a_q[c] <= lane_a[Lane];
        b_q[c] <= lane_b[Lane];
        boundary_q[c] <= lane_op[Lane] == UF_UNITE && 32'(lane_b[Lane]) == BOUNDARY;
        tag_q[c] <= lane_tag[Lane];
        peel_side_q[c] <= peel_active;
        peel_q[c] <= lane_peel[Lane];
      end
    end

    for (genvar h = 0; h < 2; h++) begin : g_slot
      sar_uf_slot #(
          .BUFFER_DEPTH(BUFFER_DEPTH)
      ) u_slot (
          .clk(clk),
          .rst_n(rst_n),
          .flush(flush),
          .start(slot_start[2*c+h]),
          .start_vertex(slot_start_vertex[2*c+h]),
          .start_own(slot_own[2*c+h]),
          .finish(finish[c]),
          .buffer_valid(buffer_valid),
          .buffer_vertex(buffer_vertex),
          .buffer_rec(buffer_rec),
          .buffer_root(buffer_root),
          .buffer_updated(buffer_updated),
          .buffer_written(buffer_written),
          .update(update),
          .grant(slot_grant[2*c+h]),
          .result_valid(slot_result_valid[2*c+h]),
          .result_rec(slot_result_rec[2*c+h]),
          .request(slot_request[2*c+h]),
          .vertex(slot_vertex[2*c+h]),
          .done(slot_done[2*c+h]),
          .held(slot_held[2*c+h]),
          .held_hit(slot_hit[2*c+h]),
          .self_rec(slot_self[2*c+h]),
          .busy(slot_busy[2*c+h])
      );
    end
  end

  // bank requests, grants and results
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      for (int s = 0; s < Slots; s++) begin
        bank_request[k][s] = slot_request[s] && bank_of(slot_vertex[s]) == k;
      end
    end
    for (int s = 0; s < Slots; s++) begin
      slot_grant[s] = 1'b0;
      slot_result_valid[s] = 1'b0;
      slot_result_rec[s] = '0;
      for (int k = 0; k < BANKS; k++) begin
        slot_grant[s] = slot_grant[s] | bank_grant[k][s];
        if (bank_result_valid[k] && 32'(bank_result_slot[k]) == s) begin
          slot_result_valid[s] = 1'b1;
          slot_result_rec[s]   = slot_result_rec[s] | bank_result_rec[k];
        end
      end
    end
  end

  sar_uf_buffer #(
      .DEPTH(BUFFER_DEPTH),
      .BANKS(BANKS),
      .URGENT_FREE(URGENT_FREE)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .write_valid(write_valid),
      .write_pair(write_pair),
      .write_a(write_a),
      .write_b(write_b),
      .write_a_held(write_a_held),
      .write_a_winner(write_a_winner),
      .write_a_loser(write_a_loser),
      .write_b_held(write_b_held),
      .write_b_winner(write_b_winner),
      .write_b_loser(write_b_loser),
      .write_b_wins(write_b_wins),
      .writeback_issue(writeback_issue),
      .writeback_done(writeback_done),
      .writeback_done_index(writeback_done_index),
      .entry_valid(buffer_valid),
      .entry_free(buffer_entry_free),
      .entry_vertex(buffer_vertex),
      .entry_rec(buffer_rec),
      .entry_root(buffer_root),
      .entry_updated(buffer_updated),
      .entry_written(buffer_written),
      .writeback_request(writeback_request),
      .writeback_index(writeback_index),
      .writeback_vertex(writeback_vertex),
      .writeback_rec(writeback_rec),
      .writeback_urgent(writeback_urgent),
      .free_count(buffer_free),
      .busy(buffer_busy)
  );

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    sar_uf_bank #(
        .SLOTS(Slots),
        .DEPTH(BankDepth),
        .BANKS(BANKS),
        .BUFFER_DEPTH(BUFFER_DEPTH),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .clear(ctrl.clear),
        .compress_enable(compress_enable),
        .read_request(bank_request[k]),
        .slot_vertex(slot_vertex),
        .read_grant(bank_grant[k]),
        .writeback_request(writeback_request[k]),
        .writeback_urgent(writeback_urgent),
        .writeback_index(writeback_index[k]),
        .writeback_vertex(writeback_vertex[k]),
        .writeback_rec(writeback_rec[k]),
        .writeback_issue(writeback_issue[k]),
        .writeback_done(writeback_done[k]),
        .writeback_done_index(writeback_done_index[k]),
        .compress_push(compress_push[k]),
        .compress_vertex(compress_vertex[k]),
        .compress_rec(compress_rec[k]),
        .buffer_valid(buffer_valid),
        .buffer_vertex(buffer_vertex),
        .buffer_rec(buffer_rec),
        .result_valid(bank_result_valid[k]),
        .result_slot(bank_result_slot[k]),
        .result_rec(bank_result_rec[k]),
        .busy(bank_busy[k])
    );
  end

  sar_uf_commit #(
      .CONTEXTS(ContextCount),
      .LANES(LANES),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .BOUNDARY(BOUNDARY)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .ready(context_ready),
      .context_op(op_q),
      .context_a(a_q),
      .context_b(b_q),
      .context_boundary(boundary_q),
      .context_tag(tag_q),
      .context_peel_side(peel_side_q),
      .context_peel(peel_q),
      .context_root_a(root_a),
      .context_root_b(root_b),
      .context_self_a(self_a),
      .context_self_b(self_b),
      .context_hit_a(hit_a),
      .context_hit_b(hit_b),
      .buffer_free(buffer_entry_free),
      .buffer_written(buffer_written),
      .free_count(buffer_free),
      .select(commit_select),
      .write_valid(write_valid),
      .write_pair(write_pair),
      .write_a(write_a),
      .write_b(write_b),
      .write_a_held(write_a_held),
      .write_a_winner(write_a_winner),
      .write_a_loser(write_a_loser),
      .write_b_held(write_b_held),
      .write_b_winner(write_b_winner),
      .write_b_loser(write_b_loser),
      .write_b_wins(write_b_wins),
      .update(update),
      .result_valid(commit_valid),
      .result_lane(commit_lane),
      .result_peel_side(commit_peel_side),
      .result_tag(commit_tag),
      .result(commit_rsp),
      .result_a(commit_a),
      .result_b(commit_b),
      .result_self_b(commit_self_b),
      .result_has_b(commit_has_b),
      .result_finds_a(commit_finds_a),
      .busy(commit_busy)
  );

  // Each lane sends one response a cycle. A commit takes the lane first, and finished finds
  // wait in their contexts.
  always_comb begin
    logic found;
    respond_pick = '0;
    for (int l = 0; l < LANES; l++) begin
      found = commit_valid && 32'(commit_lane) == l;
      for (int k = 0; k < LANE_CONTEXTS; k++) begin
        if (context_q[l*LANE_CONTEXTS+k] == CONTEXT_RESPOND && !found) begin
          respond_pick[l*LANE_CONTEXTS+k] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  // The new root of a commit is root a or root b, so a parent is compared with both and the
  // union choice picks the result.
  assign self_a_off_root = write_b_wins ? commit_rsp.self_a.parent != commit_rsp.root_b :
      commit_rsp.self_a.parent != commit_rsp.root_a;
  assign self_b_off_root = write_b_wins ? commit_self_b.parent != commit_rsp.root_b :
      commit_self_b.parent != commit_rsp.root_a;

  // A compression write carries the vertex's own record with a new parent. Only a vertex that
  // was no root when it was read qualifies, because such a record never changes otherwise
  // outside peeling.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rsp_valid_q <= '0;
      candidate_valid_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        rsp_valid_q[l] <= 1'b0;
        candidate_valid_q[2*l] <= 1'b0;
        candidate_valid_q[2*l+1] <= 1'b0;
        if (commit_valid && 32'(commit_lane) == l) begin
          rsp_valid_q[l] <= 1'b1;
          candidate_valid_q[2*l] <= compress_enable && commit_finds_a &&
              commit_rsp.self_a.parent != commit_a && self_a_off_root;
          candidate_valid_q[2*l+1] <= compress_enable && commit_has_b &&
              commit_self_b.parent != commit_b && self_b_off_root;
        end
        for (int k = 0; k < LANE_CONTEXTS; k++) begin
          if (respond_pick[l*LANE_CONTEXTS+k]) begin
            rsp_valid_q[l] <= 1'b1;
            candidate_valid_q[2*l] <= compress_enable &&
                self_a[l*LANE_CONTEXTS+k].parent != a_q[l*LANE_CONTEXTS+k] &&
                self_a[l*LANE_CONTEXTS+k].parent != root_a[l*LANE_CONTEXTS+k].vertex;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (commit_valid && 32'(commit_lane) == l) begin
        rsp_peel_q[l] <= commit_peel_side;
        rsp_tag_q[l] <= commit_tag;
        rsp_q[l] <= commit_rsp;
        candidate_vertex_q[2*l] <= commit_a;
        candidate_rec_q[2*l] <= commit_rsp.self_a;
        candidate_rec_q[2*l].parent <= commit_rsp.new_root;
        candidate_vertex_q[2*l+1] <= commit_b;
        candidate_rec_q[2*l+1] <= commit_self_b;
        candidate_rec_q[2*l+1].parent <= commit_rsp.new_root;
      end
      for (int k = 0; k < LANE_CONTEXTS; k++) begin
        if (respond_pick[l*LANE_CONTEXTS+k]) begin
          rsp_peel_q[l] <= peel_side_q[l*LANE_CONTEXTS+k];
          rsp_tag_q[l] <= tag_q[l*LANE_CONTEXTS+k];
          rsp_q[l] <= '0;
          rsp_q[l].root_a <= root_a[l*LANE_CONTEXTS+k].vertex;
          rsp_q[l].root_rec_a <= root_a[l*LANE_CONTEXTS+k].rec;
          rsp_q[l].self_a <= self_a[l*LANE_CONTEXTS+k];
          rsp_q[l].new_root <= root_a[l*LANE_CONTEXTS+k].vertex;
          rsp_q[l].new_rec <= root_a[l*LANE_CONTEXTS+k].rec;
          candidate_vertex_q[2*l] <= a_q[l*LANE_CONTEXTS+k];
          candidate_rec_q[2*l] <= self_a[l*LANE_CONTEXTS+k];
          candidate_rec_q[2*l].parent <= root_a[l*LANE_CONTEXTS+k].vertex;
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_response
    assign grow_lanes.rsp_valid[l] = rsp_valid_q[l] && !rsp_peel_q[l];
    assign grow_lanes.rsp_tag[l] = rsp_tag_q[l];
    assign grow_lanes.rsp[l] = rsp_q[l];
    assign peel_lanes.rsp_valid[l] = rsp_valid_q[l] && rsp_peel_q[l];
    assign peel_lanes.rsp_tag[l] = rsp_tag_q[l];
    assign peel_lanes.rsp[l] = rsp_q[l];
  end

  // Compression writes are hints: a candidate that finds its bank queue full is dropped.
  always_comb begin
    logic found;
    for (int k = 0; k < BANKS; k++) begin
      compress_push[k] = 1'b0;
      compress_vertex[k] = '0;
      compress_rec[k] = '0;
      found = 1'b0;
      for (int i = 0; i < Candidates; i++) begin
        if (candidate_valid_q[i] && bank_of(candidate_vertex_q[i]) == k && !found) begin
          compress_push[k] = 1'b1;
          compress_vertex[k] = candidate_vertex_q[i];
          compress_rec[k] = candidate_rec_q[i];
          found = 1'b1;
        end
      end
    end
  end

  assign ctrl.uf_idle = !(|context_busy) && !(|slot_busy) && !commit_busy && !buffer_busy &&
      !(|bank_busy) && !(|rsp_valid_q) && !(|candidate_valid_q);
endmodule
