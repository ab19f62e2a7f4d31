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
    output logic overflow
);

  localparam int unsigned JobWidth = $clog2(JOBS);
  localparam int unsigned InsertDepth = 4;
  localparam int unsigned InsertPtrWidth = $clog2(InsertDepth);
  localparam int unsigned WriteCountWidth = 5;
  localparam int unsigned WordWidth = $bits(store_word_t);
  localparam int unsigned VertexPayload = $bits(coord_t);

  typedef logic [JobWidth-1:0] job_index_t;

  typedef enum logic [1:0] {
    ACT_FREE   = 2'd0,
    ACT_RELINK = 2'd1,
    ACT_GROWN  = 2'd2
  } action_e;

  typedef struct packed {
    logic busy;
    logic armed;
    logic todo_a;
    logic wait_a;
    logic todo_b;
    logic wait_b;
    logic todo_unfreeze;
    logic wait_unfreeze;
    logic todo_write;
    logic todo_query;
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

  // store bank and free-entry stack
  sar_ram_if #(
      .WIDTH(WordWidth),
      .DEPTH(LaneEntries)
  ) bank ();

  sar_ram_sp #(
      .WIDTH(WordWidth),
      .DEPTH(LaneEntries)
  ) u_bank (
      .clk (clk),
      .port(bank.mem)
  );

  sar_ram_if #(
      .WIDTH(EntryWidth),
      .DEPTH(LaneEntries)
  ) spare ();

  sar_ram_sp #(
      .WIDTH(EntryWidth),
      .DEPTH(LaneEntries)
  ) u_spare (
      .clk (clk),
      .port(spare.mem)
  );

  // list heads
  entry_t head_q[Lists][SubLists];
  logic [Lists-1:0][SubLists-1:0] head_valid_q;
  logic [Lists-1:0] push_side_q;
  entry_t walk_head_q[Lists][SubLists];
  logic [Lists-1:0][SubLists-1:0] walk_valid_q;
  list_mask_t walk_todo_q;
  list_mask_t list_filled;

  // walker
  list_t walk_list_q;
  entry_t walk_ptr_q[SubLists];
  logic [SubLists-1:0] walk_live_q;
  logic [SubLists-1:0] walk_wait_q;
  logic walk_side_q;
  logic walk_done;
  logic walk_load;
  list_t walk_next_list;
  logic [SubLists-1:0] side_ok;
  logic read_side;
  logic read_go;

  // read, word, endpoint and arm stages
  logic read_valid_q;
  logic read_side_q;
  entry_t read_index_q;
  list_t read_list_q;
  job_index_t read_job_q;
  store_word_t read_word;
  logic word_valid_q;
  job_index_t word_job_q;
  entry_t word_index_q;
  list_t word_list_q;
  logic [PayloadWidth-1:0] word_payload_q;
  edge_ref_t word_edge;
  coord_t word_lower;
  coord_t word_upper;
  logic word_boundary;

  logic arm_valid_q;
  job_index_t arm_job_q;
  entry_t arm_index_q;
  list_t arm_list_q;
  logic [PayloadWidth-1:0] arm_payload_q;
  coord_t arm_coord_a_q;
  coord_t arm_coord_b_q;
  logic arm_boundary_q;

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

  // retire and free pool
  logic [EntryCountWidth-1:0] bump_q;
  logic [EntryCountWidth-1:0] stack_q;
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
  logic alloc_stack;
  logic alloc_bump;
  logic alloc_fail;

  logic link_valid_q;
  logic link_from_stack_q;
  entry_t link_index_q;
  list_t link_target_q;
  logic [PayloadWidth-1:0] link_payload_q;
  entry_t link_index;
  logic link_side;

  function automatic list_t bucket_of(weight_t offset, weight_t at);
    return list_t'(BucketWidth'(at + offset));
  endfunction

  // walker
  assign walk_done = walk_live_q == '0 && walk_wait_q == '0;

  always_comb begin
    walk_next_list = '0;
    for (int l = Lists - 1; l >= 0; l--) begin
      if (walk_todo_q[l]) begin
        walk_next_list = list_t'(l);
      end
    end
  end

  assign walk_load = walk_done && walk_todo_q != '0 && !drop;

  always_comb begin
    job_free = '0;
    for (int j = 0; j < JOBS; j++) begin
      job_free[j] = !job_q[j].busy;
    end
    job_pick = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (job_free[j]) begin
        job_pick = job_index_t'(j);
      end
    end
  end

  assign job_free_any = job_free != '0;

  always_comb begin
    for (int s = 0; s < SubLists; s++) begin
      side_ok[s] = walk_live_q[s] && !walk_wait_q[s];
    end
    read_side = side_ok[walk_side_q] ? walk_side_q : !walk_side_q;
  end

  assign read_go = side_ok != '0 && job_free_any && !link_valid_q && !drop;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      walk_todo_q <= '0;
      walk_list_q <= '0;
      walk_live_q <= '0;
      walk_wait_q <= '0;
      walk_side_q <= 1'b0;
      for (int s = 0; s < SubLists; s++) begin
        walk_ptr_q[s] <= '0;
      end
    end else begin
      if (take) begin
        walk_todo_q <= take_lists & list_filled;
      end else if (walk_load) begin
        walk_todo_q[walk_next_list] <= 1'b0;
      end

      if (walk_load) begin
        walk_list_q <= walk_next_list;
        walk_live_q <= walk_valid_q[walk_next_list];
        for (int s = 0; s < SubLists; s++) begin
          walk_ptr_q[s] <= walk_head_q[walk_next_list][s];
        end
      end else begin
        if (read_valid_q) begin
          walk_ptr_q[read_side_q]  <= read_word.next;
          walk_live_q[read_side_q] <= !read_word.last;
        end
      end

      if (read_valid_q) begin
        walk_wait_q[read_side_q] <= 1'b0;
      end
      if (read_go) begin
        walk_wait_q[read_side] <= 1'b1;
        walk_side_q <= !read_side;
      end
    end
  end

  // read issue and endpoints
  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      read_valid_q <= 1'b0;
      read_side_q  <= 1'b0;
      read_index_q <= '0;
      read_list_q  <= '0;
      read_job_q   <= '0;
    end else begin
      read_valid_q <= read_go;
      if (read_go) begin
        read_side_q  <= read_side;
        read_index_q <= walk_ptr_q[read_side];
        read_list_q  <= walk_list_q;
        read_job_q   <= job_pick;
      end
    end
  end

  assign read_word = store_word_t'(bank.rdata);

  // the read data is registered before the endpoint logic, to keep the macro path short
  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      word_valid_q <= 1'b0;
      word_job_q <= '0;
      word_index_q <= '0;
      word_list_q <= '0;
      word_payload_q <= '0;
    end else begin
      word_valid_q <= read_valid_q;
      if (read_valid_q) begin
        word_job_q <= read_job_q;
        word_index_q <= read_index_q;
        word_list_q <= read_list_q;
        word_payload_q <= read_word.payload;
      end
    end
  end

  assign word_edge = edge_ref_t'(word_payload_q);

  always_comb begin
    word_lower = edge_lower(word_edge);
    word_upper = edge_upper(word_edge, last_round, top_open, word_boundary);
    if (mode == MODE_EXPAND) begin
      word_lower = coord_t'(word_payload_q[VertexPayload-1:0]);
      word_upper = word_lower;
      word_boundary = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      arm_valid_q <= 1'b0;
      arm_job_q <= '0;
      arm_index_q <= '0;
      arm_list_q <= '0;
      arm_payload_q <= '0;
      arm_coord_a_q <= '0;
      arm_coord_b_q <= '0;
      arm_boundary_q <= 1'b0;
    end else begin
      arm_valid_q <= word_valid_q;
      if (word_valid_q) begin
        arm_job_q <= word_job_q;
        arm_index_q <= word_index_q;
        arm_list_q <= word_list_q;
        arm_payload_q <= word_payload_q;
        arm_coord_a_q <= word_lower;
        arm_coord_b_q <= word_upper;
        arm_boundary_q <= word_boundary;
      end
    end
  end

  // root-table requests, lowest job first, endpoint a before b; a request that waits is held
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      uf_want[j] = job_q[j].todo_a || job_q[j].todo_b;
    end
    uf_job = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (uf_want[j]) begin
        uf_job = job_index_t'(j);
      end
    end
    uf_which = !job_q[uf_job].todo_a;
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
      edge_want[j] = job_q[j].todo_unfreeze || job_q[j].todo_write;
    end
    edge_job = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (edge_want[j]) begin
        edge_job = job_index_t'(j);
      end
    end
    edge_is_write = !job_q[edge_job].todo_unfreeze;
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
    query_job = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (job_q[j].todo_query) begin
        query_job = job_index_t'(j);
      end
    end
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
      query_valid = query_valid || job_q[j].todo_query;
    end
    query_valid = query_valid && !drop;
  end

  assign query_vertex = job_q[query_job].coord_a;
  assign query_fire   = query_valid && query_ready;

  // decisions
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      job_decide[j] = job_q[j].armed && !job_q[j].decided && !job_q[j].todo_a &&
          !job_q[j].wait_a && !job_q[j].todo_b && !job_q[j].wait_b &&
          !job_q[j].todo_unfreeze && !job_q[j].wait_unfreeze;
      job_done[j] = job_q[j].decided && !job_q[j].todo_write && !job_q[j].todo_query;
    end
  end

  // retire: one job or one new edge per cycle
  always_comb begin
    retire_job = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (job_done[j]) begin
        retire_job = job_index_t'(j);
      end
    end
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

  assign alloc_stack = retire_alloc && stack_q != '0;
  assign alloc_bump = retire_alloc && stack_q == '0 && bump_q != EntryCountWidth'(LaneEntries);
  assign alloc_fail = retire_alloc && !alloc_stack && !alloc_bump;

  assign spare.req = alloc_stack || retire_free;
  assign spare.we = retire_free;
  assign spare.addr = retire_free ? stack_q[EntryWidth-1:0] : EntryWidth'(stack_q - 1'b1);
  assign spare.wdata = retire_index;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bump_q  <= '0;
      stack_q <= '0;
    end else begin
      if (alloc_bump) begin
        bump_q <= bump_q + 1'b1;
      end
      if (alloc_stack) begin
        stack_q <= stack_q - 1'b1;
      end else if (retire_free) begin
        stack_q <= stack_q + 1'b1;
      end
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

  // link: write the entry at the head of its target list
  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      link_valid_q <= 1'b0;
      link_from_stack_q <= 1'b0;
      link_index_q <= '0;
      link_target_q <= '0;
      link_payload_q <= '0;
    end else begin
      link_valid_q <= retire_write && !alloc_fail;
      link_from_stack_q <= alloc_stack;
      link_index_q <= alloc_bump ? bump_q[EntryWidth-1:0] : retire_index;
      link_target_q <= retire_target;
      link_payload_q <= retire_payload;
    end
  end

  assign link_index = link_from_stack_q ? spare.rdata : link_index_q;
  assign link_side = push_side_q[link_target_q];

  assign bank.req = link_valid_q || read_go;
  assign bank.we = link_valid_q;
  assign bank.addr = link_valid_q ? link_index : walk_ptr_q[read_side];
  assign bank.wdata = store_word_t'{
          last: !head_valid_q[link_target_q][link_side],
          next: head_q[link_target_q][link_side],
          payload: link_payload_q
      };

  // list heads
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_valid_q <= '0;
      walk_valid_q <= '0;
      push_side_q  <= '0;
      for (int l = 0; l < Lists; l++) begin
        for (int s = 0; s < SubLists; s++) begin
          head_q[l][s] <= '0;
          walk_head_q[l][s] <= '0;
        end
      end
    end else begin
      if (take) begin
        for (int l = 0; l < Lists; l++) begin
          if (take_lists[l]) begin
            walk_valid_q[l] <= head_valid_q[l];
            head_valid_q[l] <= '0;
            for (int s = 0; s < SubLists; s++) begin
              walk_head_q[l][s] <= head_q[l][s];
            end
          end
        end
      end
      if (link_valid_q) begin
        head_q[link_target_q][link_side] <= link_index;
        head_valid_q[link_target_q][link_side] <= 1'b1;
        push_side_q[link_target_q] <= !link_side;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < Lists; l++) begin
      list_filled[l] = head_valid_q[l] != '0;
    end
  end

  assign bucket_filled = list_filled[Buckets-1:0];

  // insert queue
  assign insert_ready = insert_count_q != (InsertPtrWidth + 1)'(InsertDepth) && !drop;
  assign insert_push = insert_valid && insert_ready;
  assign insert_pop = retire_insert_go;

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

  always_ff @(posedge clk) begin
    if (insert_push) begin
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

        if (arm_valid_q && arm_job_q == job_index_t'(j)) begin
          job_q[j].armed <= 1'b1;
          job_q[j].decided <= 1'b0;
          job_q[j].index <= arm_index_q;
          job_q[j].list <= arm_list_q;
          job_q[j].payload <= arm_payload_q;
          job_q[j].coord_a <= arm_coord_a_q;
          job_q[j].coord_b <= arm_coord_b_q;
          job_q[j].boundary <= arm_boundary_q;
          job_q[j].vertex_a <= vertex_index(arm_coord_a_q);
          job_q[j].vertex_b <= vertex_index(arm_coord_b_q);
          job_q[j].from_frozen <= mode == MODE_SORT && arm_list_q == list_t'(ListFrozen);
          job_q[j].still_frozen <= 1'b1;
          job_q[j].remaining <= weight_t'(arm_list_q[BucketWidth-1:0] - base);
          job_q[j].newly_a <= 1'b0;
          job_q[j].newly_b <= 1'b0;
          job_q[j].reused <= 1'b0;
          job_q[j].todo_a <= 1'b1;
          job_q[j].todo_b <= mode == MODE_SORT && !arm_boundary_q;
          job_q[j].todo_unfreeze <= mode == MODE_SORT && arm_list_q == list_t'(ListFrozen);
        end

        if (uf_fire && uf_job == job_index_t'(j)) begin
          if (uf_which) begin
            job_q[j].todo_b <= 1'b0;
            job_q[j].wait_b <= 1'b1;
          end else begin
            job_q[j].todo_a <= 1'b0;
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
            job_q[j].todo_write <= 1'b0;
          end else begin
            job_q[j].todo_unfreeze <= 1'b0;
            job_q[j].wait_unfreeze <= 1'b1;
          end
        end

        if (edge_rsp_hit && edge_rsp_job == job_index_t'(j)) begin
          job_q[j].wait_unfreeze <= 1'b0;
          job_q[j].still_frozen <= edge_rsp_rdata.frozen;
          job_q[j].remaining <= edge_rsp_rdata.remaining;
        end

        if (query_fire && query_job == job_index_t'(j)) begin
          job_q[j].todo_query <= 1'b0;
        end

        if (job_decide[j]) begin
          job_q[j].decided <= 1'b1;
          job_q[j].action  <= ACT_FREE;
          job_q[j].target  <= list_t'(ListDormant);
          unique case (mode)
            MODE_EXPAND: begin
              if (job_q[j].active_a) begin
                job_q[j].todo_query <= 1'b1;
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
                job_q[j].todo_write <= 1'b1;
              end
            end
            default: begin
              job_q[j].action <= ACT_GROWN;
              job_q[j].todo_write <= 1'b1;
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

  assign busy = take || walk_todo_q != '0 || !walk_done || read_valid_q || word_valid_q ||
      arm_valid_q ||
      job_free != '1 || link_valid_q || insert_count_q != '0 || writes_q != '0;

endmodule
