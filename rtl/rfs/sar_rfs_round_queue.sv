module sar_rfs_round_queue
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                              push,
    input  round_bits_t                       round,
    input  logic                              final_round,
    input  logic        [RoundIndexWidth-1:0] index,
    output logic                              full,
    output logic                              take,

    output logic                m_tvalid,
    input  logic                m_tready,
    output logic [SynWidth-1:0] m_tdata
);

  localparam int unsigned CountWidth = $clog2(RoundQueueDepth + 1);
  localparam int unsigned ReservedWidth = SynIndexLsb - SynFinalBit - 1;

  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    logic [RoundIndexWidth-1:0] index;
    logic                       final_round;
    round_bits_t                round;
  } entry_t;

  entry_t entry_q[RoundQueueDepth];
  count_t count_q;
  count_t count_next;
  count_t slot;
  logic write;

  assign full = count_q == count_t'(RoundQueueDepth);
  assign take = m_tvalid && m_tready;
  assign write = push && !full;
  assign slot = count_q - count_t'(take);
  assign count_next = slot + count_t'(write);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q  <= '0;
      m_tvalid <= 1'b0;
    end else begin
      count_q  <= count_next;
      m_tvalid <= count_next != '0;
    end
  end

  // entry 0 drives the master, and a round written into an empty queue shows the next cycle
  for (genvar i = 0; i < RoundQueueDepth; i++) begin : g_entry
    entry_t next;

    if (i + 1 < RoundQueueDepth) begin : g_shift
      assign next = entry_q[i+1];
    end else begin : g_last
      assign next = entry_q[i];
    end

    always_ff @(posedge clk) begin
      if (write && slot == count_t'(i)) begin
        entry_q[i] <= '{index: index, final_round: final_round, round: round};
      end else if (take) begin
        entry_q[i] <= next;
      end
    end
  end

  assign m_tdata = {entry_q[0].index, ReservedWidth'(0), entry_q[0].final_round, entry_q[0].round};

endmodule
