module sar_grow_walk
  import sar_pkg::*;
  import sar_grow_pkg::*;
#(
    parameter int unsigned JOBS = 8,
    localparam int unsigned JobWidth = $clog2(JOBS)
) (
    input logic   clk,
    input logic   rst_n,
    input logic   clear,
    input logic   drop,
    input logic   top_open,
    input round_t last_round,

    input logic take,
    input mode_e mode,
    input list_mask_t take_lists,

    input  logic                job_free_any,
    input  logic [JobWidth-1:0] job_pick,
    output logic                read_go,

    output logic arm_valid,
    output logic [JobWidth-1:0] arm_job,
    output entry_t arm_index,
    output list_t arm_list,
    output logic [PayloadWidth-1:0] arm_payload,
    output coord_t arm_coord_a,
    output coord_t arm_coord_b,
    output logic arm_boundary,

    input logic retire_write,
    input logic retire_alloc,
    input logic retire_free,
    input list_t retire_target,
    input logic [PayloadWidth-1:0] retire_payload,
    input entry_t retire_index,
    output logic alloc_fail,

    output logic [Buckets-1:0] bucket_filled,
    output logic busy
);

  localparam int unsigned WordWidth = $bits(store_word_t);
  localparam int unsigned VertexPayload = $bits(coord_t);

  typedef logic [JobWidth-1:0] job_index_t;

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

  // list heads
  entry_t head_q[Lists][SubLists];
  logic [Lists-1:0][SubLists-1:0] head_valid_q;
  logic [Lists-1:0] push_side_q;
  entry_t walk_head_q[Lists][SubLists];
  logic [Lists-1:0][SubLists-1:0] walk_valid_q;
  list_mask_t walk_pending_q;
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

  // free pool
  logic [EntryCountWidth-1:0] bump_q;
  logic [EntryCountWidth-1:0] stack_q;
  logic alloc_stack;
  logic alloc_bump;
  logic spare_push_q;
  entry_t spare_push_index_q;

  // link
  logic link_valid_q;
  logic link_from_stack_q;
  entry_t link_index_q;
  list_t link_target_q;
  logic [PayloadWidth-1:0] link_payload_q;
  entry_t link_index;
  logic link_side;

  // walker
  assign walk_done = walk_live_q == '0 && walk_wait_q == '0;

  always_comb begin
    walk_next_list = '0;
    for (int l = Lists - 1; l >= 0; l--) begin
      if (walk_pending_q[l]) begin
        walk_next_list = list_t'(l);
      end
    end
  end

  assign walk_load = walk_done && walk_pending_q != '0 && !drop;

  always_comb begin
    for (int s = 0; s < SubLists; s++) begin
      side_ok[s] = walk_live_q[s] && !walk_wait_q[s];
    end
    read_side = side_ok[walk_side_q] ? walk_side_q : !walk_side_q;
  end

  assign read_go = side_ok != '0 && job_free_any && !link_valid_q && !drop;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || drop) begin
      walk_pending_q <= '0;
      walk_list_q <= '0;
      walk_live_q <= '0;
      walk_wait_q <= '0;
      walk_side_q <= 1'b0;
      for (int s = 0; s < SubLists; s++) begin
        walk_ptr_q[s] <= '0;
      end
    end else begin
      if (take) begin
        walk_pending_q <= take_lists & list_filled;
      end else if (walk_load) begin
        walk_pending_q[walk_next_list] <= 1'b0;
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
      arm_valid <= 1'b0;
      arm_job <= '0;
      arm_index <= '0;
      arm_list <= '0;
      arm_payload <= '0;
      arm_coord_a <= '0;
      arm_coord_b <= '0;
      arm_boundary <= 1'b0;
    end else begin
      arm_valid <= word_valid_q;
      if (word_valid_q) begin
        arm_job <= word_job_q;
        arm_index <= word_index_q;
        arm_list <= word_list_q;
        arm_payload <= word_payload_q;
        arm_coord_a <= word_lower;
        arm_coord_b <= word_upper;
        arm_boundary <= word_boundary;
      end
    end
  end

  // free pool
  assign alloc_stack = retire_alloc && stack_q != '0;
  assign alloc_bump  = retire_alloc && stack_q == '0 && bump_q != EntryCountWidth'(LaneEntries);
  assign alloc_fail  = retire_alloc && !alloc_stack && !alloc_bump;

  // A freed entry is written into the stack one cycle late, from registers, so that no late retire
  // decision reaches the stack RAM. Reads and writes then both address the top (stack_q - 1), and a
  // pop in the cycle of the write takes the entry from spare_push_index_q.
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

  assign spare.req = spare_push_q || stack_q != '0;
  assign spare.we = spare_push_q;
  assign spare.addr = EntryWidth'(stack_q - 1'b1);
  assign spare.wdata = spare_push_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bump_q <= '0;
      stack_q <= '0;
      spare_push_q <= 1'b0;
    end else begin
      if (alloc_bump) begin
        bump_q <= bump_q + 1'b1;
      end
      if (alloc_stack) begin
        stack_q <= stack_q - 1'b1;
      end else if (retire_free) begin
        stack_q <= stack_q + 1'b1;
      end
      spare_push_q <= retire_free;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_free) begin
      spare_push_index_q <= retire_index;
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
      link_from_stack_q <= alloc_stack && !spare_push_q;
      if (alloc_bump) begin
        link_index_q <= bump_q[EntryWidth-1:0];
      end else if (alloc_stack && spare_push_q) begin
        link_index_q <= spare_push_index_q;
      end else begin
        link_index_q <= retire_index;
      end
      link_target_q  <= retire_target;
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
        end
      end
    end else begin
      if (take) begin
        for (int l = 0; l < Lists; l++) begin
          if (take_lists[l]) begin
            walk_valid_q[l] <= head_valid_q[l];
            head_valid_q[l] <= '0;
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

  // The walk heads are not reset by clear, whose fan-out makes it late at their enables. A list
  // is walked only after the take that copies its heads, so a head left from before the clear is
  // never read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < Lists; l++) begin
        for (int s = 0; s < SubLists; s++) begin
          walk_head_q[l][s] <= '0;
        end
      end
    end else if (take) begin
      for (int l = 0; l < Lists; l++) begin
        if (take_lists[l]) begin
          for (int s = 0; s < SubLists; s++) begin
            walk_head_q[l][s] <= head_q[l][s];
          end
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < Lists; l++) begin
      list_filled[l] = head_valid_q[l] != '0;
    end
  end

  assign bucket_filled = list_filled[Buckets-1:0];

  assign busy = walk_pending_q != '0 || !walk_done || read_valid_q || word_valid_q || arm_valid ||
      link_valid_q;

endmodule
