module sar_bpd_check_node_formal
  import sar_bpd_pkg::*;
(
    input logic clk,

    // free choices of the check unit
    input logic                                update,
    input logic                                open,
    input logic                                detection,
    input logic [SideEdges-1:0]                present,
    input logic [SideEdges-1:0][EdgeWidth-1:0] edge_index,
    input logic [SideEdges-1:0][ MagWidth-1:0] magnitude,
    input logic [SideEdges-1:0]                sign,
    input logic [SideEdges-1:0]                decision
);

  typedef logic [MagWidth-1:0] mag_t;

  localparam mag_t Largest = mag_t'(MsgMax);

  logic [     MagWidth-1:0] min1;
  logic [     MagWidth-1:0] min2;
  logic [    EdgeWidth-1:0] min_edge;
  logic                     sign_product;
  logic [DetectorEdges-1:0] signs;
  logic                     parity;

  sar_bpd_check_node u_dut (
      .clk         (clk),
      .update      (update),
      .open        (open),
      .detection   (detection),
      .present     (present),
      .edge_index  (edge_index),
      .magnitude   (magnitude),
      .sign        (sign),
      .decision    (decision),
      .min1        (min1),
      .min2        (min2),
      .min_edge    (min_edge),
      .sign_product(sign_product),
      .signs       (signs),
      .parity      (parity)
  );

  // A port without a message carries 31 and no sign or decision. Every edge of a detector takes
  // one message per row, so the edges of one update differ and an edge is not received twice.
  logic                     opened_q = 1'b0;
  logic [DetectorEdges-1:0] received_q;
  logic [DetectorEdges-1:0] base_received;

  assign base_received = open ? '0 : received_q;

  always_comb begin
    if (update) begin
      for (int k = 0; k < SideEdges; k++) begin
        assume (present[k] || (magnitude[k] == Largest && !sign[k] && !decision[k]));
        assume (!present[k] || !base_received[edge_index[k]]);
        for (int j = 0; j < k; j++) begin
          assume (!(present[j] && present[k] && edge_index[j] == edge_index[k]));
        end
      end
      assume (opened_q || open);
    end
  end

  // the row as received since it opened: the two smallest magnitudes, one at a time, the sign
  // and decision products, and the magnitude and sign of every edge
  mag_t smallest_q;
  mag_t second_q;
  logic sign_product_q;
  logic parity_q;
  mag_t edge_magnitude_q[DetectorEdges];
  logic [DetectorEdges-1:0] edge_sign_q;

  mag_t smallest;
  mag_t second;
  logic sign_product_d;
  logic parity_d;
  logic [DetectorEdges-1:0] received_d;
  mag_t edge_magnitude_d[DetectorEdges];
  logic [DetectorEdges-1:0] edge_sign_d;

  always_comb begin
    smallest = open ? Largest : smallest_q;
    second = open ? Largest : second_q;
    sign_product_d = open ? detection : sign_product_q;
    parity_d = open ? detection : parity_q;
    received_d = base_received;
    edge_magnitude_d = edge_magnitude_q;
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
        edge_magnitude_d[edge_index[k]] = magnitude[k];
        edge_sign_d[edge_index[k]] = sign[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update) begin
      opened_q <= 1'b1;
      smallest_q <= smallest;
      second_q <= second;
      sign_product_q <= sign_product_d;
      parity_q <= parity_d;
      received_q <= received_d;
      edge_magnitude_q <= edge_magnitude_d;
      edge_sign_q <= edge_sign_d;
    end
  end

  // properties
  always_comb begin
    if (opened_q) begin
      f_order : assert (min1 <= min2);
      f_min1 : assert (min1 == smallest_q);
      f_min2 : assert (min2 == second_q);
      f_sign_product : assert (sign_product == sign_product_q);
      f_parity : assert (parity == parity_q);
      f_min_edge :
      assert (min1 == min2 || (received_q[min_edge] && edge_magnitude_q[min_edge] == min1));
      f_signs : assert (signs == edge_sign_q);
    end
  end

  // covers
  always_comb begin
    if (opened_q) begin
      c_full_row : cover (received_q == '1 && min1 != min2 && min2 != Largest);
      c_tie : cover (received_q[min_edge] && min1 == min2 && min1 != Largest);
    end
  end
endmodule
