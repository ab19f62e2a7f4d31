module sar_grow_lane
  import sar_pkg::*;
  import sar_grow_pkg::*;
#(
    parameter int unsigned JOBS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic drop,
    input logic top_open,
    input round_t last_round,
    input weight_t base,

    input logic take,
    input mode_e mode,
    input list_mask_t take_lists,

    input  logic    insert_valid,
    output logic    insert_ready,
    input  insert_t insert_data,

    output logic   query_valid,
    input  logic   query_ready,
    output coord_t query_vertex,

    output logic    uf_req_valid,
    input  logic    uf_req_ready,
    output uf_op_e  uf_req_op,
    output vertex_t uf_req_a,
    output vertex_t uf_req_b,
    output tag_t    uf_req_tag,
    input  logic    uf_rsp_valid,
    input  tag_t    uf_rsp_tag,
    input  uf_rsp_t uf_rsp,

    output logic        edge_req_valid,
    input  logic        edge_req_ready,
    output edge_op_e    edge_req_op,
    output edge_ref_t   edge_req_edge,
    output edge_state_t edge_req_wdata,
    output tag_t        edge_req_tag,
    input  logic        edge_rsp_valid,
    input  tag_t        edge_rsp_tag,
    input  edge_state_t edge_rsp_rdata,

    output logic busy,
    output logic [Buckets-1:0] bucket_filled,
    output logic signed [DeltaWidth-1:0] active_delta,
    output logic reopen,
    output logic room,
    output logic overflow
);

  localparam int unsigned JobWidth = $clog2(JOBS);
  localparam int unsigned InsertDepth = 4;
  localparam int unsigned InsertPtrWidth = $clog2(InsertDepth);
  localparam int unsigned WriteCountWidth = 5;

  typedef logic [JobWidth-1:0] job_index_t;

  typedef enum logic [1:0] {
    ACT_FREE   = 2'd0,
    ACT_RELINK = 2'd1,
    ACT_GROWN  = 2'd2
  } action_e;

  typedef struct packed {
    logic busy;
    logic armed;
    logic pending_a;
    logic wait_a;
    logic pending_b;
    logic wait_b;
    logic pending_unfreeze;
    logic wait_unfreeze;
    logic pending_write;
    logic pending_query;
    logic decided;
    action_e action;
    list_t target;
    entry_t index;
    list_t list;
    logic [PayloadWidth-1:0] payload;
    coord_t coord_a;
    coord_t coord_b;
    logic boundary;
    vertex_t vertex_a;
    vertex_t vertex_b;
    vertex_t root_a;
    vertex_t root_b;
    logic active_a;
    logic active_b;
    weight_t remaining;
    logic from_frozen;
    logic still_frozen;
    logic newly_a;
    logic newly_b;
    logic reused;
  } job_t;

  localparam edge_state_t GrownState = '{
      stored: 1'b1,
      frozen: 1'b0,
      grown: 1'b1,
      forest: 1'b0,
      remaining: '0
  };

  // list store and walker
  logic read_go;
  logic arm_valid;
  job_index_t arm_job;
  entry_t arm_index;
  list_t arm_list;
  logic [PayloadWidth-1:0] arm_payload;
  coord_t arm_coord_a;
  coord_t arm_coord_b;
  logic arm_boundary;
  logic alloc_fail;
  logic walk_busy;

  // jobs
  job_t job_q[JOBS];
  logic [JOBS-1:0] job_free;
  logic job_free_any;
  job_index_t job_pick;
  logic [JOBS-1:0] job_decide;
  logic [JOBS-1:0] job_done;

  // root-table requests
  logic [JOBS-1:0] uf_want;
  job_index_t uf_job;
  logic uf_which;
  logic uf_fire;
  logic uf_rsp_hit;
  job_index_t uf_rsp_job;
  logic uf_rsp_which;
  logic signed [DeltaWidth-1:0] unite_delta;
  logic unite_reopen;

  // edge-state requests
  logic [JOBS-1:0] edge_want;
  job_index_t edge_job;
  logic edge_is_write;
  logic edge_fire;
  logic edge_rsp_hit;
  job_index_t edge_rsp_job;
  logic [WriteCountWidth-1:0] writes_q;

  // requests held while they wait
  logic uf_hold_q;
  job_index_t uf_hold_job_q;
  logic uf_hold_which_q;
  logic edge_hold_q;
  job_index_t edge_hold_job_q;
  logic edge_hold_write_q;
  logic query_hold_q;
  job_index_t query_hold_job_q;

  // expansion queries
  job_index_t query_job;
  logic query_fire;

  // insert queue
  insert_t insert_q[InsertDepth];
  logic [InsertPtrWidth-1:0] insert_rd_q;
  logic [InsertPtrWidth-1:0] insert_wr_q;
  logic [InsertPtrWidth:0] insert_count_q;
  logic insert_push;
  logic insert_pop;

  // free entries that no queued edge has claimed
  logic [EntryCountWidth-1:0] unclaimed_q;
  logic [EntryCountWidth-1:0] unclaimed_kept;
  logic [EntryCountWidth-1:0] unclaimed_taken;
  logic freed_q;

  // retire
  logic retire_turn_q;
  logic retire_job_go;
  logic retire_insert_go;
  job_index_t retire_job;
  job_t retire_rec;
  logic retire_write;
  logic retire_alloc;
  logic retire_free;
  logic retire_release;
  list_t retire_target;
  logic [PayloadWidth-1:0] retire_payload;
  entry_t retire_index;

  function automatic list_t bucket_of(weight_t offset, weight_t at);
    return list_t'(BucketWidth'(at + offset));
  endfunction

  // lowest set job of a mask, job 0 when none is set
  function automatic job_index_t lowest_job(logic [JOBS-1:0] mask);
    job_index_t pick;
    pick = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (mask[j]) begin
        pick = job_index_t'(j);
      end
    end
    return pick;
  endfunction

  // lowest free job, which the next read takes
  always_comb begin
    job_free = '0;
    for (int j = 0; j < JOBS; j++) begin
      job_free[j] = !job_q[j].busy;
    end
    job_pick = lowest_job(job_free);
  end

  assign job_free_any = job_free != '0;

  // list store and walker
  sar_grow_walk #(
      .JOBS(JOBS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .drop(drop),
      .top_open(top_open),
      .last_round(last_round),
      .take(take),
      .mode(mode),
      .take_lists(take_lists),
      .job_free_any(job_free_any),
      .job_pick(job_pick),
      .read_go(read_go),
      .arm_valid(arm_valid),
      .arm_job(arm_job),
      .arm_index(arm_index),
      .arm_list(arm_list),
      .arm_payload(arm_payload),
      .arm_coord_a(arm_coord_a),
      .arm_coord_b(arm_coord_b),
      .arm_boundary(arm_boundary),
      .retire_write(retire_write),
      .retire_alloc(retire_alloc),
      .retire_free(retire_free),
      .retire_target(retire_target),
      .retire_payload(retire_payload),
      .retire_index(retire_index),
      .alloc_fail(alloc_fail),
      .bucket_filled(bucket_filled),
      .busy(walk_busy)
  );

  // root-table requests, lowest job first, endpoint a before b; a request that waits is held
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      uf_want[j] = job_q[j].pending_a || job_q[j].pending_b;
    end
    uf_job   = lowest_job(uf_want);
    uf_which = !job_q[uf_job].pending_a;
    if (uf_hold_q) begin
      uf_job   = uf_hold_job_q;
      uf_which = uf_hold_which_q;
    end
  end

  assign uf_req_valid = uf_want != '0 && !drop;
  assign uf_req_op = (mode == MODE_GROW) ? UF_UNITE : UF_FIND;
  assign uf_req_a = uf_which ? job_q[uf_job].vertex_b : job_q[uf_job].vertex_a;
  assign uf_req_b = job_q[uf_job].boundary ? vertex_t'(BoundaryVertex) : job_q[uf_job].vertex_b;
  assign uf_req_tag = tag_t'({uf_job, uf_which});
  assign uf_fire = uf_req_valid && uf_req_ready;

  assign uf_rsp_hit = uf_rsp_valid && !uf_rsp_tag[TagOwnBit] && !drop;
  assign uf_rsp_job = uf_rsp_tag[JobWidth:1];
  assign uf_rsp_which = uf_rsp_tag[0];

  // change of the active-cluster count and re-walk trigger of one union
  always_comb begin
    logic active_new;
    logic active_a;
    logic active_b;
    active_new = cluster_active(uf_rsp.new_rec);
    active_a = cluster_active(uf_rsp.root_rec_a);
    active_b = cluster_active(uf_rsp.root_rec_b);
    unite_delta = '0;
    unite_reopen = 1'b0;
    if (job_q[uf_rsp_job].boundary) begin
      unite_delta = DeltaWidth'(active_new) - DeltaWidth'(active_a);
    end else if (!uf_rsp.same) begin
      unite_delta = DeltaWidth'(active_new) - DeltaWidth'(active_a) - DeltaWidth'(active_b);
      unite_reopen = active_new &&
          ((!active_a && uf_rsp.root_rec_a.size > size_t'(1)) ||
           (!active_b && uf_rsp.root_rec_b.size > size_t'(1)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      active_delta <= '0;
      reopen <= 1'b0;
    end else begin
      active_delta <= '0;
      reopen <= 1'b0;
      if (uf_rsp_hit && mode == MODE_GROW) begin
        active_delta <= unite_delta;
        reopen <= unite_reopen;
      end
    end
  end

  // edge-state requests: unfreeze before write
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      edge_want[j] = job_q[j].pending_unfreeze || job_q[j].pending_write;
    end
    edge_job = lowest_job(edge_want);
    edge_is_write = !job_q[edge_job].pending_unfreeze;
    if (edge_hold_q) begin
      edge_job = edge_hold_job_q;
      edge_is_write = edge_hold_write_q;
    end
  end

  assign edge_req_valid = edge_want != '0 && !drop;
  assign edge_req_op = edge_is_write ? EDGE_WRITE : EDGE_UNFREEZE;
  assign edge_req_edge = edge_ref_t'(job_q[edge_job].payload);
  assign edge_req_tag = edge_is_write ? tag_t'(1 << TagOwnBit) : tag_t'(edge_job);
  assign edge_fire = edge_req_valid && edge_req_ready;

  always_comb begin
    edge_req_wdata = GrownState;
    if (mode != MODE_GROW) begin
      edge_req_wdata = '{
          stored: 1'b1,
          frozen: 1'b1,
          grown: 1'b0,
          forest: 1'b0,
          remaining: job_q[edge_job].remaining
      };
    end
  end

  assign edge_rsp_hit = edge_rsp_valid && !edge_rsp_tag[TagOwnBit] && !drop;
  assign edge_rsp_job = edge_rsp_tag[JobWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      writes_q <= '0;
    end else begin
      writes_q <= writes_q + WriteCountWidth'(edge_fire && edge_is_write) -
          WriteCountWidth'(edge_rsp_valid && edge_rsp_tag[TagOwnBit]);
    end
  end

  // expansion queries
  always_comb begin
    logic [JOBS-1:0] query_want;
    for (int j = 0; j < JOBS; j++) begin
      query_want[j] = job_q[j].pending_query;
    end
    query_job = lowest_job(query_want);
    if (query_hold_q) begin
      query_job = query_hold_job_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      uf_hold_q <= 1'b0;
      uf_hold_job_q <= '0;
      uf_hold_which_q <= 1'b0;
      edge_hold_q <= 1'b0;
      edge_hold_job_q <= '0;
      edge_hold_write_q <= 1'b0;
      query_hold_q <= 1'b0;
      query_hold_job_q <= '0;
    end else begin
      uf_hold_q <= uf_req_valid && !uf_req_ready;
      uf_hold_job_q <= uf_job;
      uf_hold_which_q <= uf_which;
      edge_hold_q <= edge_req_valid && !edge_req_ready;
      edge_hold_job_q <= edge_job;
      edge_hold_write_q <= edge_is_write;
      query_hold_q <= query_valid && !query_ready;
      query_hold_job_q <= query_job;
    end
  end

  always_comb begin
    query_valid = 1'b0;
    for (int j = 0; j < JOBS; j++) begin
      query_valid = query_valid || job_q[j].pending_query;
    end
    query_valid = query_valid && !drop;
  end

  assign query_vertex = job_q[query_job].coord_a;
  assign query_fire   = query_valid && query_ready;

  // decisions
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      job_decide[j] = job_q[j].armed && !job_q[j].decided && !job_q[j].pending_a &&
          !job_q[j].wait_a && !job_q[j].pending_b && !job_q[j].wait_b &&
          !job_q[j].pending_unfreeze && !job_q[j].wait_unfreeze;
      job_done[j] = job_q[j].decided && !job_q[j].pending_write && !job_q[j].pending_query;
    end
  end

  // retire: one job or one new edge per cycle
  always_comb begin
    retire_job = lowest_job(job_done);
    retire_rec = job_q[retire_job];
  end

  assign retire_job_go = job_done != '0 && !drop && (insert_count_q == '0 || !retire_turn_q);
  assign retire_insert_go = insert_count_q != '0 && !drop && !retire_job_go;

  always_comb begin
    retire_write = 1'b0;
    retire_alloc = 1'b0;
    retire_free = 1'b0;
    retire_release = 1'b1;
    retire_target = list_t'(ListPending);
    retire_payload = retire_rec.payload;
    retire_index = retire_rec.index;
    if (retire_job_go) begin
      unique case (retire_rec.action)
        ACT_RELINK: begin
          retire_write  = 1'b1;
          retire_target = retire_rec.target;
        end
        ACT_GROWN: begin
          if (retire_rec.newly_a || retire_rec.newly_b) begin
            retire_write = 1'b1;
            retire_alloc = retire_rec.reused;
            retire_payload = PayloadWidth'(retire_rec.newly_a ? retire_rec.coord_a :
                                                                retire_rec.coord_b);
            retire_release = !(retire_rec.newly_a && retire_rec.newly_b);
          end else begin
            retire_free = !retire_rec.reused;
          end
        end
        default: retire_free = 1'b1;
      endcase
    end else if (retire_insert_go) begin
      retire_write   = 1'b1;
      retire_alloc   = 1'b1;
      retire_target  = bucket_of(insert_q[insert_rd_q].remaining, base);
      retire_payload = insert_q[insert_rd_q].edge_ref;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      retire_turn_q <= 1'b0;
      overflow <= 1'b0;
    end else begin
      overflow <= alloc_fail;
      if (retire_job_go || retire_insert_go) begin
        retire_turn_q <= retire_job_go;
      end
    end
  end

  // insert queue
  assign insert_ready = insert_count_q != (InsertPtrWidth + 1)'(InsertDepth) && !drop;
  assign insert_push  = insert_valid && insert_ready;
  assign insert_pop   = retire_insert_go;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      insert_rd_q <= '0;
      insert_wr_q <= '0;
      insert_count_q <= '0;
    end else begin
      if (insert_push) begin
        insert_wr_q <= insert_wr_q + 1'b1;
      end
      if (insert_pop) begin
        insert_rd_q <= insert_rd_q + 1'b1;
      end
      insert_count_q <= insert_count_q + (InsertPtrWidth + 1)'(insert_push) -
          (InsertPtrWidth + 1)'(insert_pop);
    end
  end

  // An edge claims its entry when the lane takes it into the insert queue, so that the spread
  // never hands a lane more edges than it has free entries. A freed entry is counted a cycle late,
  // which keeps the retire decision off the count, and the late push only picks between two
  // counts formed from registers. A job never allocates, because a grown edge always has a
  // clustered end, so the count leaves job allocations out and the checker asserts that none
  // happens.
  assign unclaimed_kept  = unclaimed_q + EntryCountWidth'(freed_q);
  assign unclaimed_taken = unclaimed_kept - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      unclaimed_q <= EntryCountWidth'(LaneEntries);
      freed_q <= 1'b0;
      room <= 1'b1;
    end else begin
      unclaimed_q <= insert_push ? unclaimed_taken : unclaimed_kept;
      freed_q <= retire_free;
      room <= insert_push ? unclaimed_taken != '0 : unclaimed_kept != '0;
    end
  end

  // The free entry at the write pointer takes the offered edge in every cycle with room, so
  // that the late insert_valid only moves the pointer.
  always_ff @(posedge clk) begin
    if (insert_ready) begin
      insert_q[insert_wr_q] <= insert_data;
    end
  end

  // job table
  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      for (int j = 0; j < JOBS; j++) begin
        job_q[j] <= '0;
      end
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (read_go && job_pick == job_index_t'(j)) begin
          job_q[j].busy <= 1'b1;
        end

        if (arm_valid && arm_job == job_index_t'(j)) begin
          job_q[j].armed <= 1'b1;
          job_q[j].decided <= 1'b0;
          job_q[j].index <= arm_index;
          job_q[j].list <= arm_list;
          job_q[j].payload <= arm_payload;
          job_q[j].coord_a <= arm_coord_a;
          job_q[j].coord_b <= arm_coord_b;
          job_q[j].boundary <= arm_boundary;
          job_q[j].vertex_a <= vertex_index(arm_coord_a);
          job_q[j].vertex_b <= vertex_index(arm_coord_b);
          job_q[j].from_frozen <= mode == MODE_SORT && arm_list == list_t'(ListFrozen);
          job_q[j].still_frozen <= 1'b1;
          job_q[j].remaining <= weight_t'(arm_list[BucketWidth-1:0] - base);
          job_q[j].newly_a <= 1'b0;
          job_q[j].newly_b <= 1'b0;
          job_q[j].reused <= 1'b0;
          job_q[j].pending_a <= 1'b1;
          job_q[j].pending_b <= mode == MODE_SORT && !arm_boundary;
          job_q[j].pending_unfreeze <= mode == MODE_SORT && arm_list == list_t'(ListFrozen);
        end

        if (uf_fire && uf_job == job_index_t'(j)) begin
          if (uf_which) begin
            job_q[j].pending_b <= 1'b0;
            job_q[j].wait_b <= 1'b1;
          end else begin
            job_q[j].pending_a <= 1'b0;
            job_q[j].wait_a <= 1'b1;
          end
        end

        if (uf_rsp_hit && uf_rsp_job == job_index_t'(j)) begin
          if (mode == MODE_GROW) begin
            job_q[j].wait_a  <= 1'b0;
            job_q[j].newly_a <= uf_rsp.newly_a;
            job_q[j].newly_b <= uf_rsp.newly_b && !job_q[j].boundary;
          end else if (uf_rsp_which) begin
            job_q[j].wait_b   <= 1'b0;
            job_q[j].root_b   <= uf_rsp.root_a;
            job_q[j].active_b <= cluster_active(uf_rsp.root_rec_a);
          end else begin
            job_q[j].wait_a   <= 1'b0;
            job_q[j].root_a   <= uf_rsp.root_a;
            job_q[j].active_a <= cluster_active(uf_rsp.root_rec_a);
          end
        end

        if (edge_fire && edge_job == job_index_t'(j)) begin
          if (edge_is_write) begin
            job_q[j].pending_write <= 1'b0;
          end else begin
            job_q[j].pending_unfreeze <= 1'b0;
            job_q[j].wait_unfreeze <= 1'b1;
          end
        end

        if (edge_rsp_hit && edge_rsp_job == job_index_t'(j)) begin
          job_q[j].wait_unfreeze <= 1'b0;
          job_q[j].still_frozen <= edge_rsp_rdata.frozen;
          job_q[j].remaining <= edge_rsp_rdata.remaining;
        end

        if (query_fire && query_job == job_index_t'(j)) begin
          job_q[j].pending_query <= 1'b0;
        end

        if (job_decide[j]) begin
          job_q[j].decided <= 1'b1;
          job_q[j].action  <= ACT_FREE;
          job_q[j].target  <= list_t'(ListDormant);
          unique case (mode)
            MODE_EXPAND: begin
              if (job_q[j].active_a) begin
                job_q[j].pending_query <= 1'b1;
              end else begin
                job_q[j].action <= ACT_RELINK;
              end
            end
            MODE_SORT: begin
              if (job_q[j].from_frozen && !job_q[j].still_frozen) begin
                job_q[j].action <= ACT_FREE;
              end else if (!job_q[j].boundary && job_q[j].root_a == job_q[j].root_b) begin
                job_q[j].action <= ACT_FREE;
              end else if (job_q[j].active_a || (!job_q[j].boundary && job_q[j].active_b)) begin
                job_q[j].action <= ACT_RELINK;
                job_q[j].target <= bucket_of(job_q[j].remaining, base);
              end else begin
                job_q[j].action <= ACT_RELINK;
                job_q[j].target <= list_t'(ListFrozen);
                job_q[j].pending_write <= 1'b1;
              end
            end
            default: begin
              job_q[j].action <= ACT_GROWN;
              job_q[j].pending_write <= 1'b1;
            end
          endcase
        end

        if (retire_job_go && retire_job == job_index_t'(j)) begin
          if (retire_release) begin
            job_q[j].busy <= 1'b0;
            job_q[j].armed <= 1'b0;
            job_q[j].decided <= 1'b0;
          end else begin
            job_q[j].newly_a <= 1'b0;
            job_q[j].reused  <= 1'b1;
          end
        end
      end
    end
  end

  assign busy = take || walk_busy || job_free != '1 || insert_count_q != '0 || writes_q != '0;

endmodule
