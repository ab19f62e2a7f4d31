module sar_rfs_round_pending
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  push,
    input logic  final_round,
    input logic  from_data,
    input time_t deadline,
    input logic  pop,
    input logic  flush,

    output logic  head_valid,
    output logic  head_final,
    output logic  head_from_data,
    output time_t head_deadline,
    output logic  room
);

  localparam int unsigned CountWidth = $clog2(PendingDepth + 1);

  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    time_t deadline;
    logic  final_round;
    logic  from_data;
  } entry_t;

  entry_t entry_q [PendingDepth];
  count_t count_q;
  count_t slot;

  assign slot = count_q - count_t'(pop);

  assign head_valid = count_q != '0;
  assign head_final = entry_q[0].final_round;
  assign head_from_data = entry_q[0].from_data;
  assign head_deadline = entry_q[0].deadline;
  assign room = count_q != count_t'(PendingDepth);

  // a flush drops every entry, including one pushed in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      count_q <= '0;
    end else begin
      count_q <= count_q - count_t'(pop) + count_t'(push);
    end
  end

  // oldest entry first, the list shifts down on a pop
  for (genvar i = 0; i < PendingDepth; i++) begin : g_entry
    entry_t next;

    if (i + 1 < PendingDepth) begin : g_shift
      assign next = entry_q[i+1];
    end else begin : g_last
      assign next = entry_q[i];
    end

    always_ff @(posedge clk) begin
      if (push && slot == count_t'(i)) begin
        entry_q[i] <= '{deadline: deadline, final_round: final_round, from_data: from_data};
      end else if (pop) begin
        entry_q[i] <= next;
      end
    end
  end

endmodule
