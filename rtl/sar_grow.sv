module sar_grow
  import sar_pkg::*;
  import sar_grow_pkg::*;
#(
    parameter int unsigned JOBS = 8
) (
    input logic clk,
    input logic rst_n,
    sar_ctrl_if.grow ctrl,
    sar_defect_if.sink defects,
    sar_vtx_if.client vtx,
    sar_edge_if.client edges,
    sar_uf_if.client uf
);

  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned SeedCountWidth = 6;
  localparam int unsigned ChangeWidth = 6;
  localparam tag_t SeedTag = tag_t'(1 << TagOwnBit);
  localparam int unsigned SeedTags = 8;
  localparam int unsigned SeedTagWidth = $clog2(SeedTags);

  typedef enum logic [3:0] {
    GROW_IDLE   = 4'd0,
    GROW_CHECK  = 4'd1,
    GROW_EXPAND = 4'd2,
    GROW_SORT   = 4'd3,
    GROW_FILL   = 4'd4,
    GROW_PICK   = 4'd5,
    GROW_TAKE   = 4'd6,
    GROW_UNITE  = 4'd7,
    GROW_FINISH = 4'd8,
    GROW_DONE   = 4'd9,
    GROW_HALT   = 4'd10
  } grow_state_e;

  grow_state_e state_q;
  logic halted_q;
  logic aborted_q;
  logic drop;
  logic failed;

  // step control
  logic take_q;
  mode_e mode_q;
  list_mask_t take_lists_q;
  weight_t base_q;
  logic reopen_q;
  logic rewalk_q;
  logic [Buckets-1:0] filled_q;
  logic [Buckets-1:0] lanes_filled;
  logic [Buckets-1:0] filled_turned;
  weight_t min_offset;
  logic [CountWidth-1:0] active_q;
  logic signed [ChangeWidth-1:0] change_sum;
  logic signed [ChangeWidth-1:0] change_q;
  logic settling;

  // lanes
  logic [Lanes-1:0] lane_busy;
  logic [Buckets-1:0] lane_filled[Lanes];
  logic signed [DeltaWidth-1:0] lane_delta[Lanes];
  logic [Lanes-1:0] lane_reopen;
  logic [Lanes-1:0] lane_room;
  logic [Lanes-1:0] lane_overflow;
  logic [Lanes-1:0] lane_insert_valid;
  logic [Lanes-1:0] lane_insert_ready;
  insert_t lane_insert_data[Lanes];
  logic [Lanes-1:0] lane_query_valid;
  logic [Lanes-1:0] lane_query_ready;
  coord_t lane_query_vertex[Lanes];
  logic [Lanes-1:0] lane_uf_valid;
  logic [Lanes-1:0] lane_uf_ready;
  uf_op_e lane_uf_op[Lanes];
  vertex_t lane_uf_a[Lanes];
  vertex_t lane_uf_b[Lanes];
  tag_t lane_uf_tag[Lanes];
  logic lanes_busy;

  // seeding
  logic seed_valid_q;
  coord_t seed_vertex_q;
  vertex_t seed_dense_q;
  logic seed_uf_pending_q;
  logic seed_query_pending_q;
  logic [LaneWidth-1:0] seed_lane_q;
  logic [SeedCountWidth-1:0] seed_wait_q;
  logic [Lanes-1:0] seed_on_lane;
  logic seed_uf_fire;
  logic seed_query_fire;
  logic [Lanes-1:0] seed_rsp;
  logic [SeedTags-1:0] seed_open_q[Lanes];
  logic [SeedTagWidth-1:0] seed_next_q[Lanes];
  logic [Lanes-1:0] seed_room;
  logic signed [DeltaWidth-1:0] seed_delta_q[Lanes];
  logic defect_take;

  // expansion queries
  logic query_room;
  logic query_any;
  logic query_fire;
  logic [LaneWidth-1:0] query_lane;
  logic query_hold_q;
  logic [LaneWidth-1:0] query_hold_lane_q;
  tag_t query_tag_q;
  logic spread_busy;
  logic spread_overflow;

  // A failure of this unit only stops its steps and seeding. Requests already presented stay
  // valid until the abort, because the other units hold them to the handshake until then.
  assign drop = ctrl.abort || aborted_q;
  assign failed = spread_overflow || lane_overflow != '0;
  assign lanes_busy = lane_busy != '0;

  // lanes
  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    sar_grow_lane #(
        .JOBS(JOBS)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .clear(ctrl.clear),
        .drop(drop),
        .top_open(ctrl.top_open),
        .last_round(ctrl.last_round),
        .base(base_q),
        .take(take_q),
        .mode(mode_q),
        .take_lists(take_lists_q),
        .insert_valid(lane_insert_valid[i]),
        .insert_ready(lane_insert_ready[i]),
        .insert_data(lane_insert_data[i]),
        .query_valid(lane_query_valid[i]),
        .query_ready(lane_query_ready[i]),
        .query_vertex(lane_query_vertex[i]),
        .uf_req_valid(lane_uf_valid[i]),
        .uf_req_ready(lane_uf_ready[i]),
        .uf_req_op(lane_uf_op[i]),
        .uf_req_a(lane_uf_a[i]),
        .uf_req_b(lane_uf_b[i]),
        .uf_req_tag(lane_uf_tag[i]),
        .uf_rsp_valid(uf.rsp_valid[i]),
        .uf_rsp_tag(uf.rsp_tag[i]),
        .uf_rsp(uf.rsp[i]),
        .edge_req_valid(edges.req_valid[i]),
        .edge_req_ready(edges.req_ready[i]),
        .edge_req_op(edges.req_op[i]),
        .edge_req_edge(edges.req_edge[i]),
        .edge_req_wdata(edges.req_wdata[i]),
        .edge_req_tag(edges.req_tag[i]),
        .edge_rsp_valid(edges.rsp_valid[i]),
        .edge_rsp_tag(edges.rsp_tag[i]),
        .edge_rsp_rdata(edges.rsp_rdata[i]),
        .busy(lane_busy[i]),
        .bucket_filled(lane_filled[i]),
        .active_delta(lane_delta[i]),
        .reopen(lane_reopen[i]),
        .room(lane_room[i]),
        .overflow(lane_overflow[i])
    );

    // a seed borrows the root-table lane while the lane itself is quiet
    assign seed_room[i] = !seed_open_q[i][seed_next_q[i]];
    assign seed_on_lane[i] = seed_uf_pending_q && seed_lane_q == LaneWidth'(i) &&
        !lane_uf_valid[i] && seed_room[i] && !drop;
    assign uf.req_valid[i] = lane_uf_valid[i] || seed_on_lane[i];
    assign uf.req_op[i] = lane_uf_valid[i] ? lane_uf_op[i] : UF_SEED;
    assign uf.req_a[i] = lane_uf_valid[i] ? lane_uf_a[i] : seed_dense_q;
    assign uf.req_b[i] = lane_uf_valid[i] ? lane_uf_b[i] : seed_dense_q;
    assign uf.req_tag[i] = lane_uf_valid[i] ? lane_uf_tag[i] : SeedTag | tag_t'(seed_next_q[i]);
    assign uf.req_peel[i] = '0;
    assign lane_uf_ready[i] = uf.req_ready[i];
    assign seed_rsp[i] = uf.rsp_valid[i] && uf.rsp_tag[i][TagOwnBit] && !drop;

    // Seed responses come back in any order, so every open seed of a lane has a tag of its own.
    // The next tag is taken in turn and only when its last seed has answered, which keeps the
    // tag of a waiting request stable.
    always_ff @(posedge clk) begin
      if (!rst_n || ctrl.clear || drop) begin
        seed_open_q[i] <= '0;
        seed_next_q[i] <= '0;
      end else begin
        if (seed_rsp[i]) begin
          seed_open_q[i][uf.rsp_tag[i][SeedTagWidth-1:0]] <= 1'b0;
        end
        if (seed_on_lane[i] && uf.req_ready[i]) begin
          seed_open_q[i][seed_next_q[i]] <= 1'b1;
          seed_next_q[i] <= seed_next_q[i] + 1'b1;
        end
      end
    end
  end

  // new candidates from expansion queries
  sar_grow_spread u_spread (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl.clear),
      .drop(drop),
      .query_fire(query_fire),
      .query_room(query_room),
      .rsp_valid(vtx.rsp_valid),
      .rsp_edges(vtx.rsp_edges),
      .insert_valid(lane_insert_valid),
      .insert_ready(lane_insert_ready),
      .insert_data(lane_insert_data),
      .lane_room(lane_room),
      .overflow(spread_overflow),
      .busy(spread_busy)
  );

  // query arbitration, seeding first, a waiting lane held
  always_comb begin
    query_lane = '0;
    for (int i = Lanes - 1; i >= 0; i--) begin
      if (lane_query_valid[i]) begin
        query_lane = LaneWidth'(i);
      end
    end
    if (query_hold_q) begin
      query_lane = query_hold_lane_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear || drop) begin
      query_hold_q <= 1'b0;
      query_hold_lane_q <= '0;
    end else begin
      query_hold_q <= vtx.req_valid && !vtx.req_ready && !seed_query_pending_q;
      query_hold_lane_q <= query_lane;
    end
  end

  assign query_any = seed_query_pending_q || lane_query_valid != '0;
  assign vtx.req_valid = query_any && query_room && !drop;
  assign vtx.req_vertex = seed_query_pending_q ? seed_vertex_q : lane_query_vertex[query_lane];
  assign vtx.req_expand = 1'b1;
  assign vtx.req_tag = query_tag_q;
  assign query_fire = vtx.req_valid && vtx.req_ready;
  assign seed_query_fire = query_fire && seed_query_pending_q;

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      lane_query_ready[i] = vtx.req_ready && query_room && !drop && !seed_query_pending_q &&
          query_lane == LaneWidth'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear) begin
      query_tag_q <= '0;
    end else if (query_fire) begin
      query_tag_q <= query_tag_q + 1'b1;
    end
  end

  // seeding
  assign defects.ready = ctrl.phase == PHASE_SEED && (halted_q || !seed_valid_q);
  assign defect_take   = defects.valid && defects.ready && !halted_q && !drop;
  assign seed_uf_fire  = (seed_on_lane & uf.req_ready) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear || drop) begin
      seed_valid_q <= 1'b0;
      seed_vertex_q <= '0;
      seed_dense_q <= '0;
      seed_uf_pending_q <= 1'b0;
      seed_query_pending_q <= 1'b0;
      seed_lane_q <= '0;
    end else begin
      if (defect_take) begin
        seed_valid_q <= 1'b1;
        seed_vertex_q <= defects.vertex;
        seed_dense_q <= vertex_index(defects.vertex);
        seed_uf_pending_q <= 1'b1;
        seed_query_pending_q <= 1'b1;
      end else begin
        if (seed_uf_fire) begin
          seed_uf_pending_q <= 1'b0;
          seed_lane_q <= seed_lane_q + 1'b1;
        end
        if (seed_query_fire) begin
          seed_query_pending_q <= 1'b0;
        end
        seed_valid_q <= (seed_uf_pending_q && !seed_uf_fire) ||
            (seed_query_pending_q && !seed_query_fire);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear || drop) begin
      seed_wait_q <= '0;
      for (int i = 0; i < Lanes; i++) begin
        seed_delta_q[i] <= '0;
      end
    end else begin
      seed_wait_q <= seed_wait_q + SeedCountWidth'(seed_uf_fire) - SeedCountWidth'($countones(
          seed_rsp
      ));
      for (int i = 0; i < Lanes; i++) begin
        seed_delta_q[i] <= '0;
        if (seed_rsp[i]) begin
          seed_delta_q[i] <= DeltaWidth'(!uf.rsp[i].root_rec_a.boundary) -
              DeltaWidth'(cluster_active(uf.rsp[i].root_rec_a));
        end
      end
    end
  end

  // active-cluster count, the changes summed a cycle ahead of the count
  always_comb begin
    settling = change_q != '0;
    for (int i = 0; i < Lanes; i++) begin
      settling = settling || lane_delta[i] != '0 || seed_delta_q[i] != '0;
    end
    change_sum = '0;
    for (int i = 0; i < Lanes; i++) begin
      change_sum = change_sum + ChangeWidth'(lane_delta[i]) + ChangeWidth'(seed_delta_q[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear) begin
      change_q <= '0;
      active_q <= '0;
    end else if (drop) begin
      change_q <= '0;
    end else begin
      change_q <= change_sum;
      active_q <= active_q + CountWidth'(change_q);
    end
  end

  // lowest filled bucket above the base
  always_comb begin
    lanes_filled = '0;
    for (int i = 0; i < Lanes; i++) begin
      lanes_filled = lanes_filled | lane_filled[i];
    end
    for (int b = 0; b < Buckets; b++) begin
      filled_turned[b] = filled_q[BucketWidth'(b)+base_q];
    end
    min_offset = '0;
    for (int b = Buckets - 1; b >= 0; b--) begin
      if (filled_turned[b]) begin
        min_offset = weight_t'(b);
      end
    end
  end

  // steps
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear) begin
      aborted_q <= 1'b0;
    end else if (ctrl.abort) begin
      aborted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear) begin
      state_q <= GROW_IDLE;
      halted_q <= 1'b0;
      take_q <= 1'b0;
      mode_q <= MODE_EXPAND;
      take_lists_q <= '0;
      base_q <= '0;
      reopen_q <= 1'b0;
      rewalk_q <= 1'b0;
      filled_q <= '0;
      ctrl.grow_done <= 1'b0;
      ctrl.fail_edge <= 1'b0;
    end else begin
      take_q <= 1'b0;
      ctrl.grow_done <= 1'b0;
      ctrl.fail_edge <= failed && !halted_q;
      if (lane_reopen != '0) begin
        reopen_q <= 1'b1;
      end

      if (ctrl.abort || (failed && !halted_q)) begin
        halted_q <= 1'b1;
        state_q  <= GROW_HALT;
      end else if (!halted_q) begin
        unique case (state_q)
          GROW_IDLE: begin
            if (ctrl.phase == PHASE_GROW && ctrl.grow_start) begin
              state_q <= GROW_CHECK;
            end
          end
          GROW_CHECK: begin
            if (settling) begin
              state_q <= GROW_CHECK;
            end else if (active_q == '0) begin
              state_q <= GROW_FINISH;
            end else begin
              rewalk_q <= reopen_q;
              reopen_q <= 1'b0;
              take_q <= 1'b1;
              mode_q <= MODE_EXPAND;
              take_lists_q <= '0;
              take_lists_q[ListPending] <= 1'b1;
              take_lists_q[ListDormant] <= reopen_q;
              state_q <= GROW_EXPAND;
            end
          end
          GROW_EXPAND: begin
            if (!take_q && !lanes_busy && !spread_busy) begin
              take_q <= 1'b1;
              mode_q <= MODE_SORT;
              take_lists_q <= '0;
              take_lists_q[Buckets-1:0] <= '1;
              take_lists_q[ListFrozen] <= rewalk_q;
              state_q <= GROW_SORT;
            end
          end
          GROW_SORT: begin
            if (!take_q && !lanes_busy) begin
              state_q <= GROW_FILL;
            end
          end
          GROW_FILL: begin
            filled_q <= lanes_filled;
            state_q  <= GROW_PICK;
          end
          GROW_PICK: begin
            if (filled_q == '0) begin
              state_q <= GROW_FINISH;
            end else begin
              base_q  <= base_q + min_offset;
              state_q <= GROW_TAKE;
            end
          end
          GROW_TAKE: begin
            take_q <= 1'b1;
            mode_q <= MODE_GROW;
            take_lists_q <= '0;
            take_lists_q[ListWidth'(base_q)] <= 1'b1;
            state_q <= GROW_UNITE;
          end
          GROW_UNITE: begin
            if (!take_q && !lanes_busy) begin
              state_q <= GROW_CHECK;
            end
          end
          GROW_FINISH: begin
            ctrl.grow_done <= 1'b1;
            state_q <= GROW_DONE;
          end
          default: ;
        endcase
      end
    end
  end

  assign ctrl.seed_idle = !seed_valid_q && seed_wait_q == '0 && !spread_busy && !lanes_busy &&
      !settling;
  assign ctrl.grow_idle = (state_q == GROW_IDLE || state_q == GROW_DONE || state_q == GROW_HALT) &&
      !seed_valid_q && seed_wait_q == '0 && !spread_busy && !lanes_busy && !settling;

endmodule
