module sar_graph_sched
  import sar_graph_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [RequesterCount-1:0] request,
    input bank_mask_t need[RequesterCount],
    input bank_mask_t write_busy,

    output logic [RequesterCount-1:0] grant
);

  localparam int unsigned PointerWidth = $clog2(RequesterCount);

  logic [PointerWidth-1:0] head_q;
  bank_mask_t taken;

  // Requesters are served from the head in rotating order. The head holds its banks while it
  // waits, so that a vertex query needing four banks is not starved by single-bank lane traffic.
  always_comb begin
    int unsigned index;

    taken = write_busy;
    grant = '0;
    for (int unsigned j = 0; j < RequesterCount; j++) begin
      index = 32'(head_q) + j;
      if (index >= RequesterCount) begin
        index = index - RequesterCount;
      end
      if (request[index] && !flush && (need[index] & taken) == '0) begin
        grant[index] = 1'b1;
      end
      if (request[index] && (grant[index] || j == 0)) begin
        taken = taken | need[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (!request[head_q] || grant[head_q]) begin
      head_q <= (head_q == PointerWidth'(RequesterCount - 1)) ? '0 : head_q + 1'b1;
    end
  end

endmodule
