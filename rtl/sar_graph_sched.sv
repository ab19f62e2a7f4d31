module sar_graph_sched
  import sar_graph_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [RequesterCount-1:0] request,
    input bank_mask_t need[RequesterCount],
    input bank_mask_t reserved,

    output logic [RequesterCount-1:0] grant
);

  logic [RequesterCount-1:0] head_q;
  logic [RequesterCount-1:0] clash[RequesterCount];
  logic [RequesterCount-1:0] busy;
  logic [RequesterCount-1:0] order_grant[RequesterCount];
  logic [RequesterCount-1:0] any_grant;

  // bank conflicts between requesters and with the reserved write-back slots
  always_comb begin
    for (int unsigned i = 0; i < RequesterCount; i++) begin
      busy[i] = (need[i] & reserved) != '0;
      for (int unsigned k = 0; k < RequesterCount; k++) begin
        clash[i][k] = (need[i] & need[k]) != '0;
      end
    end
  end

  // Requesters are served from the head in rotating order. The head holds its banks while it
  // waits, so that a vertex query needing four banks is not starved by single-bank lane traffic.
  // Every head value has its own fixed-priority chain, and the one-hot head picks one, so that
  // no request or need is selected by a computed index.
  always_comb begin
    logic [RequesterCount-1:0] holds;
    logic blocked;
    int unsigned index;
    int unsigned earlier;

    for (int unsigned h = 0; h < RequesterCount; h++) begin
      holds = '0;
      order_grant[h] = '0;
      for (int unsigned j = 0; j < RequesterCount; j++) begin
        index = h + j;
        if (index >= RequesterCount) begin
          index = index - RequesterCount;
        end
        blocked = busy[index];
        for (int unsigned n = 0; n < j; n++) begin
          earlier = h + n;
          if (earlier >= RequesterCount) begin
            earlier = earlier - RequesterCount;
          end
          blocked = blocked || (holds[earlier] && clash[earlier][index]);
        end
        order_grant[h][index] = request[index] && !blocked;
        holds[index] = request[index] && (order_grant[h][index] || j == 0);
      end
    end
  end

  always_comb begin
    any_grant = '0;
    for (int unsigned h = 0; h < RequesterCount; h++) begin
      any_grant = any_grant | (head_q[h] ? order_grant[h] : '0);
    end
  end

  assign grant = flush ? '0 : any_grant;

  // the head moves on once it is served or has nothing to ask
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= RequesterCount'(1);
    end else if ((head_q & request & ~grant) == '0) begin
      head_q <= {head_q[RequesterCount-2:0], head_q[RequesterCount-1]};
    end
  end

endmodule
