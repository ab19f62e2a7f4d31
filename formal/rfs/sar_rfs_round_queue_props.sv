module sar_rfs_round_queue_props
  import sar_rfs_pkg::*;
#(
    localparam int unsigned CountWidth = $clog2(RoundQueueDepth + 1),
    localparam int unsigned SlotWidth = $clog2(RoundQueueDepth),
    localparam int unsigned ReservedWidth = SynIndexLsb - SynFinalBit - 1
) (
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input types_t                  close,
    input types_t                  head_final,
    input round_bits_t [Types-1:0] round,
    input types_t                  overrun,

    input types_t                           tvalid,
    input types_t                           tready,
    input logic   [Types-1:0][SynWidth-1:0] tdata
);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SynWidth-1:0] beat_t;

  // every round closed into a queue and not yet taken, oldest first, and the index of each run
  beat_t held_q[Types][RoundQueueDepth];
  count_t count_q[Types];
  logic [RoundIndexWidth-1:0] index_q[Types];
  types_t full;
  types_t take;

  always_comb begin
    for (int unsigned t = 0; t < Types; t++) begin
      full[t] = 32'(count_q[t]) == RoundQueueDepth;
      take[t] = tvalid[t] && tready[t] && count_q[t] != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < Types; t++) begin
      count_t kept;

      kept = count_q[t] - count_t'(take[t]);
      if (take[t]) begin
        for (int unsigned i = 0; i + 1 < RoundQueueDepth; i++) begin
          held_q[t][i] <= held_q[t][i+1];
        end
      end
      if (close[t] && !full[t]) begin
        held_q[t][SlotWidth'(kept)] <= {index_q[t], ReservedWidth'(0), head_final[t], round[t]};
      end

      if (!rst_n) begin
        count_q[t] <= '0;
      end else begin
        count_q[t] <= kept + count_t'(close[t] && !full[t]);
      end
      if (!rst_n || start) begin
        index_q[t] <= '0;
      end else if (close[t]) begin
        index_q[t] <= head_final[t] ? '0 : index_q[t] + 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar t = 0; t < Types; t++) begin : g_type
    a_queue_drop :
    assert property (overrun[t] == (close[t] && full[t]))
    else $error("type %0d: drop %b with %0d rounds held", t, overrun[t], count_q[t]);

    a_queue_valid :
    assert property (tvalid[t] == (count_q[t] != '0))
    else $error("type %0d: tvalid %b with %0d rounds held", t, tvalid[t], count_q[t]);

    a_queue_beat :
    assert property (tvalid[t] |-> tdata[t] == held_q[t][0])
    else $error("type %0d: beat %h where round %h is the oldest held", t, tdata[t], held_q[t][0]);
  end

endmodule
