module sar_uf_bank
  import sar_pkg::*;
  import sar_uf_pkg::*;
#(
    parameter int unsigned SLOTS = 32,
    parameter int unsigned DEPTH = 547,
    parameter int unsigned BANKS = 4,
    parameter int unsigned BUFFER_DEPTH = 8,
    parameter int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned SlotIndexWidth = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned IndexWidth = (BUFFER_DEPTH > 1) ? $clog2(BUFFER_DEPTH) : 1,
    localparam int unsigned QueueWidth = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1,
    localparam int unsigned BankBits = (BANKS > 1) ? $clog2(BANKS) : 0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic clear,
    input logic compress_enable,

    input logic [SLOTS-1:0] read_request,
    input vertex_t slot_vertex[SLOTS],
    output logic [SLOTS-1:0] read_grant,

    input logic writeback_request,
    input logic writeback_urgent,
    input logic [IndexWidth-1:0] writeback_index,
    input vertex_t writeback_vertex,
    input uf_rec_t writeback_rec,
    output logic writeback_issue,
    output logic writeback_done,
    output logic [IndexWidth-1:0] writeback_done_index,

    input logic compress_push,
    input vertex_t compress_vertex,
    input uf_rec_t compress_rec,

    input logic [BUFFER_DEPTH-1:0] buffer_valid,
    input vertex_t buffer_vertex[BUFFER_DEPTH],
    input uf_rec_t buffer_rec[BUFFER_DEPTH],

    output logic result_valid,
    output logic [SlotIndexWidth-1:0] result_slot,
    output uf_rec_t result_rec,

    output logic busy
);

  localparam int unsigned RecWidth = $bits(uf_rec_t);
  localparam int unsigned QueueCountWidth = $clog2(QUEUE_DEPTH + 1);

  // compression queue
  vertex_t queue_vertex_q[QUEUE_DEPTH];
  uf_rec_t queue_rec_q[QUEUE_DEPTH];
  logic [QueueWidth-1:0] queue_head_q;
  logic [QueueWidth-1:0] queue_tail_q;
  logic [QueueCountWidth-1:0] queue_count_q;
  logic queue_push;
  logic queue_pop;
  logic compress_full;

  // arbitration
  logic [SLOTS-1:0] above_q;
  logic [SLOTS-1:0] read_span;
  logic [SLOTS-1:0] read_pick;
  logic [SlotIndexWidth-1:0] read_slot;
  vertex_t read_vertex;
  logic any_read;
  logic use_read;
  logic use_writeback;
  logic use_compress;
  logic writeback_first;
  logic writeback_turn_q;

  // access stage
  logic mem_valid_q;
  access_e mem_kind_q;
  logic [AddrWidth-1:0] mem_addr_q;
  uf_rec_t mem_wdata_q;
  logic [SlotIndexWidth-1:0] mem_slot_q;
  vertex_t mem_vertex_q;
  logic [IndexWidth-1:0] mem_index_q;
  logic mem_enable;

  // result stage
  logic data_valid_q;
  logic [SlotIndexWidth-1:0] data_slot_q;
  vertex_t data_vertex_q;
  logic data_stored_q;
  logic [BUFFER_DEPTH-1:0] data_hit;
  uf_rec_t data_forward;

  logic [DEPTH-1:0] stored_q;

  sar_ram_if #(
      .WIDTH(RecWidth),
      .DEPTH(DEPTH)
  ) ram ();

  // queue
  assign compress_full = 32'(queue_count_q) == QUEUE_DEPTH;
  assign queue_push = compress_push && !compress_full && compress_enable;
  assign queue_pop = use_compress;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !compress_enable) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= (32'(queue_tail_q) == QUEUE_DEPTH - 1) ? '0 : queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= (32'(queue_head_q) == QUEUE_DEPTH - 1) ? '0 : queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QueueCountWidth'(queue_push) - QueueCountWidth'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_vertex_q[queue_tail_q] <= compress_vertex;
      queue_rec_q[queue_tail_q] <= compress_rec;
    end
  end

  // bits at and above the lowest set bit, by a prefix OR of log depth
  function automatic logic [SLOTS-1:0] at_and_above(logic [SLOTS-1:0] vector);
    logic [SLOTS-1:0] result;
    result = vector;
    for (int step = 1; step < SLOTS; step = 2 * step) begin
      result = result | (result << step);
    end
    return result;
  endfunction

  // Round-robin read pick. The pick and the next start mask both come from one prefix OR,
  // because a serial priority chain over the slots does not fit the cycle.
  always_comb begin
    logic [SLOTS-1:0] upper;

    upper = read_request & above_q;
    read_span = (|upper) ? at_and_above(upper) : at_and_above(read_request);
    read_pick = read_span & ~(read_span << 1);

    read_slot = '0;
    read_vertex = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (read_pick[s]) begin
        read_slot   = read_slot | SlotIndexWidth'(s);
        read_vertex = read_vertex | slot_vertex[s];
      end
    end
  end

  // Reads and write-backs take turns on the port, and write-backs go first while the buffer is
  // short of room. Compression writes take what is left.
  assign any_read = |read_request;
  assign use_writeback = writeback_request && (writeback_urgent || !any_read || writeback_turn_q);
  assign use_read = any_read && !use_writeback;
  assign use_compress = !any_read && !writeback_request && compress_enable && queue_count_q != '0;

  // A picked slot always has a request, so the grant leaves out the request OR and waits for the
  // write-back terms alone.
  assign writeback_first = writeback_request && (writeback_urgent || writeback_turn_q);
  assign read_grant = writeback_first ? '0 : read_pick;
  assign writeback_issue = use_writeback;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      writeback_turn_q <= 1'b0;
    end else if (any_read && writeback_request) begin
      writeback_turn_q <= !use_writeback;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_q <= '1;
    end else if (use_read) begin
      above_q <= read_span << 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mem_valid_q <= 1'b0;
    end else begin
      mem_valid_q <= use_read || use_writeback || use_compress;
    end
  end

  always_ff @(posedge clk) begin
    if (use_writeback) begin
      mem_kind_q   <= ACCESS_WRITEBACK;
      mem_addr_q   <= AddrWidth'(writeback_vertex >> BankBits);
      mem_wdata_q  <= writeback_rec;
      mem_vertex_q <= writeback_vertex;
    end else if (use_read) begin
      mem_kind_q   <= ACCESS_READ;
      mem_addr_q   <= AddrWidth'(read_vertex >> BankBits);
      mem_vertex_q <= read_vertex;
    end else begin
      mem_kind_q   <= ACCESS_COMPRESS;
      mem_addr_q   <= AddrWidth'(queue_vertex_q[queue_head_q] >> BankBits);
      mem_wdata_q  <= queue_rec_q[queue_head_q];
      mem_vertex_q <= queue_vertex_q[queue_head_q];
    end
    mem_slot_q  <= read_slot;
    mem_index_q <= writeback_index;
  end

  // A compression write is dropped here when the phase has left growth in the meantime.
  assign mem_enable = mem_valid_q && !flush && (mem_kind_q != ACCESS_COMPRESS || compress_enable);

  assign ram.req = mem_enable;
  assign ram.we = mem_kind_q != ACCESS_READ;
  assign ram.addr = mem_addr_q;
  assign ram.wdata = mem_wdata_q;

  sar_ram_sp #(
      .WIDTH(RecWidth),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk (clk),
      .port(ram.mem)
  );

  assign writeback_done = mem_valid_q && mem_kind_q == ACCESS_WRITEBACK;
  assign writeback_done_index = mem_index_q;

  // valid bits
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stored_q <= '0;
    end else if (mem_enable && mem_kind_q != ACCESS_READ) begin
      stored_q[mem_addr_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= mem_enable && mem_kind_q == ACCESS_READ;
    end
  end

  always_ff @(posedge clk) begin
    data_slot_q   <= mem_slot_q;
    data_vertex_q <= mem_vertex_q;
    data_stored_q <= stored_q[mem_addr_q];
  end

  // read data, the buffer ahead of the RAM
  always_comb begin
    data_forward = '0;
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      data_hit[i] = buffer_valid[i] && buffer_vertex[i] == data_vertex_q;
      if (data_hit[i]) begin
        data_forward = data_forward | buffer_rec[i];
      end
    end
  end

  assign result_valid = data_valid_q;
  assign result_slot = data_slot_q;
  assign result_rec = (|data_hit) ? data_forward :
      data_stored_q ? uf_rec_t'(ram.rdata) : fresh_record(
      data_vertex_q
  );

  assign busy = mem_valid_q || data_valid_q || queue_count_q != '0;
endmodule
