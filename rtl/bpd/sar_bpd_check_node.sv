module sar_bpd_check_node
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

    output logic [     MagWidth-1:0] min1,
    output logic [     MagWidth-1:0] min2,
    output logic [    EdgeWidth-1:0] min_edge,
    output logic                     sign_product,
    output logic [DetectorEdges-1:0] signs,
    output logic                     parity
);

  logic [MagWidth-1:0] base_min1;
  logic [MagWidth-1:0] base_min2;
  logic [EdgeWidth-1:0] base_edge;
  logic base_sign_product;
  logic [DetectorEdges-1:0] base_signs;
  logic base_parity;

  logic le01;
  logic le02;
  logic le12;
  logic [SideEdges-1:0] first;
  logic [SideEdges-1:0] second;
  logic [SideEdges-1:0] below_min1;
  logic [SideEdges-1:0] below_min2;
  logic [MagWidth-1:0] new_min1;
  logic [MagWidth-1:0] new_min2;
  logic [EdgeWidth-1:0] new_edge;
  logic first_below_min1;
  logic first_below_min2;
  logic second_below_min1;

  logic [MagWidth-1:0] min1_d;
  logic [MagWidth-1:0] min2_d;
  logic [EdgeWidth-1:0] min_edge_d;
  logic sign_product_d;
  logic [DetectorEdges-1:0] signs_d;
  logic parity_d;

  logic [MagWidth-1:0] min1_q;
  logic [MagWidth-1:0] min2_q;
  logic [EdgeWidth-1:0] min_edge_q;
  logic sign_product_q;
  logic [DetectorEdges-1:0] signs_q;
  logic parity_q;

  // An opened row starts from magnitudes of 31. Ports without a message also carry 31, so they
  // can only tie with a real magnitude, and a tie at 31 gives every edge the same message.
  always_comb begin
    base_min1 = open ? MagWidth'(MsgMax) : min1_q;
    base_min2 = open ? MagWidth'(MsgMax) : min2_q;
    base_edge = open ? '0 : min_edge_q;
    base_sign_product = open ? detection : sign_product_q;
    base_signs = open ? '0 : signs_q;
    base_parity = open ? detection : parity_q;
  end

  // order of the incoming magnitudes
  assign le01 = magnitude[0] <= magnitude[1];
  assign le02 = magnitude[0] <= magnitude[2];
  assign le12 = magnitude[1] <= magnitude[2];

  assign first[0] = le01 && le02;
  assign first[1] = !le01 && le12;
  assign first[2] = !le02 && !le12;
  assign second[0] = (first[1] && le02) || (first[2] && le01);
  assign second[1] = (first[0] && le12) || (first[2] && !le01);
  assign second[2] = (first[0] && !le12) || (first[1] && !le02);

  for (genvar k = 0; k < SideEdges; k++) begin : g_port
    assign below_min1[k] = magnitude[k] < base_min1;
    assign below_min2[k] = magnitude[k] < base_min2;
  end

  always_comb begin
    new_min1 = '0;
    new_min2 = '0;
    new_edge = '0;
    for (int k = 0; k < SideEdges; k++) begin
      new_min1 |= first[k] ? magnitude[k] : '0;
      new_min2 |= second[k] ? magnitude[k] : '0;
      new_edge |= first[k] ? edge_index[k] : '0;
    end
  end

  assign first_below_min1  = |(first & below_min1);
  assign first_below_min2  = |(first & below_min2);
  assign second_below_min1 = |(second & below_min1);

  // merge with the stored pair
  always_comb begin
    if (first_below_min1) begin
      min1_d = new_min1;
      min_edge_d = new_edge;
      min2_d = second_below_min1 ? new_min2 : base_min1;
    end else begin
      min1_d = base_min1;
      min_edge_d = base_edge;
      min2_d = first_below_min2 ? new_min1 : base_min2;
    end
  end

  // signs and parity
  always_comb begin
    sign_product_d = base_sign_product ^ (^(sign & present));
    parity_d = base_parity ^ (^(decision & present));
    signs_d = base_signs;
    for (int k = 0; k < SideEdges; k++) begin
      if (present[k]) begin
        signs_d[edge_index[k]] = sign[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update) begin
      min1_q <= min1_d;
      min2_q <= min2_d;
      min_edge_q <= min_edge_d;
      sign_product_q <= sign_product_d;
      signs_q <= signs_d;
      parity_q <= parity_d;
    end
  end

  assign min1 = min1_q;
  assign min2 = min2_q;
  assign min_edge = min_edge_q;
  assign sign_product = sign_product_q;
  assign signs = signs_q;
  assign parity = parity_q;

endmodule
