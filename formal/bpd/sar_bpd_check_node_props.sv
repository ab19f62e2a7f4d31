module sar_bpd_check_node_props
  import sar_bpd_pkg::*;
(
    input logic clk,

    input logic                                update,
    input logic                                open,
    input logic                                detection,
    input logic [SideEdges-1:0]                present,
    input logic [SideEdges-1:0][EdgeWidth-1:0] edge_index,
    input logic [SideEdges-1:0][ MagWidth-1:0] magnitude,
    input logic [SideEdges-1:0]                sign,
    input logic [SideEdges-1:0]                decision,

    input logic [     MagWidth-1:0] min1,
    input logic [     MagWidth-1:0] min2,
    input logic [    EdgeWidth-1:0] min_edge,
    input logic                     sign_product,
    input logic [DetectorEdges-1:0] signs,
    input logic                     parity
);

  typedef logic [MagWidth-1:0] mag_t;

  localparam mag_t Largest = mag_t'(MsgMax);

  // The node has no reset, so the row is followed from its first opening on.
  logic opened_q = 1'b0;
  mag_t smallest_q;
  mag_t second_q;
  logic sign_product_q;
  logic parity_q;
  logic [DetectorEdges-1:0] received_q;
  mag_t edge_magnitude_q[DetectorEdges];
  logic [DetectorEdges-1:0] edge_sign_q;

  logic [DetectorEdges-1:0] base_received;
  logic ports_legal;

  assign base_received = open ? '0 : received_q;

  always_comb begin
    ports_legal = 1'b1;
    for (int k = 0; k < SideEdges; k++) begin
      if (!present[k] && !(magnitude[k] == Largest && !sign[k] && !decision[k])) begin
        ports_legal = 1'b0;
      end
      if (present[k] && base_received[edge_index[k]]) begin
        ports_legal = 1'b0;
      end
      for (int j = 0; j < k; j++) begin
        if (present[j] && present[k] && edge_index[j] == edge_index[k]) begin
          ports_legal = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update && (open || opened_q)) begin
      mag_t smallest;
      mag_t second;
      logic sign_product_d;
      logic parity_d;
      logic [DetectorEdges-1:0] received_d;
      logic [DetectorEdges-1:0] edge_sign_d;

      smallest = open ? Largest : smallest_q;
      second = open ? Largest : second_q;
      sign_product_d = open ? detection : sign_product_q;
      parity_d = open ? detection : parity_q;
      received_d = base_received;
      edge_sign_d = open ? '0 : edge_sign_q;
      for (int k = 0; k < SideEdges; k++) begin
        if (present[k]) begin
          if (magnitude[k] < smallest) begin
            second   = smallest;
            smallest = magnitude[k];
          end else if (magnitude[k] < second) begin
            second = magnitude[k];
          end
          sign_product_d = sign_product_d ^ sign[k];
          parity_d = parity_d ^ decision[k];
          received_d[edge_index[k]] = 1'b1;
          edge_magnitude_q[edge_index[k]] <= magnitude[k];
          edge_sign_d[edge_index[k]] = sign[k];
        end
      end

      opened_q <= 1'b1;
      smallest_q <= smallest;
      second_q <= second;
      sign_product_q <= sign_product_d;
      parity_q <= parity_d;
      received_q <= received_d;
      edge_sign_q <= edge_sign_d;
    end
  end

  default disable iff (!opened_q);

  default clocking @(posedge clk);
  endclocking

  a_node_ports :
  assert property (update |-> ports_legal)
  else $error("update with an absent port that carries a message, or an edge received twice");

  a_node_order :
  assert property (min1 <= min2)
  else $error("min1 %0d above min2 %0d", min1, min2);

  a_node_minima :
  assert property (min1 == smallest_q && min2 == second_q)
  else $error("minima %0d, %0d where %0d, %0d were received", min1, min2, smallest_q, second_q);

  a_node_signs :
  assert property (sign_product == sign_product_q && signs == edge_sign_q)
  else
    $error(
        "sign product %b, signs %b where %b, %b were received",
        sign_product,
        signs,
        sign_product_q,
        edge_sign_q
    );

  a_node_parity :
  assert property (parity == parity_q)
  else $error("parity %b where %b was received", parity, parity_q);

  a_node_min_edge :
  assert property (min1 == min2 || (received_q[min_edge] && edge_magnitude_q[min_edge] == min1))
  else $error("edge %0d of the smallest magnitude %0d", min_edge, min1);

endmodule
