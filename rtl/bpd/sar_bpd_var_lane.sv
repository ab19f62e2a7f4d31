module sar_bpd_var_lane
  import sar_bpd_pkg::*;
(
    input logic clk,

    input logic                            read_valid,
    input marginal_t                       read_marginal,
    input logic signed [   PriorWidth-1:0] read_prior,
    input logic signed [StrengthWidth-1:0] read_strength,

    input logic                 message_valid,
    input msg_t                 message_c2v  [SideEdges],
    input logic [SideEdges-1:0] message_sides,

    input logic                         sum_valid,
    input logic signed [PriorWidth-1:0] sum_prior,
    input logic                         sum_zero,

    input  logic                      write_valid,
    input  logic      [SideEdges-1:0] write_sides,
    input  logic                      write_present,
    output marginal_t                 write_marginal,

    output msg_t v2c_msg [SideEdges],
    output logic decision
);

  localparam int unsigned MemoryShift = 3;
  localparam int unsigned DifferenceWidth = MarginalWidth + 1;
  localparam int unsigned ProductWidth = StrengthWidth + DifferenceWidth;
  localparam int unsigned ScaledWidth = ProductWidth - MemoryShift;
  localparam int unsigned PriorSumWidth = ScaledWidth + 1;
  localparam int unsigned MessageSumWidth = MsgWidth + 2;
  localparam int unsigned MarginalSumWidth = MarginalWidth + 1;

  typedef logic signed [StrengthWidth-1:0] strength_t;
  typedef logic signed [DifferenceWidth-1:0] difference_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [PriorSumWidth-1:0] prior_sum_t;
  typedef logic signed [MessageSumWidth-1:0] message_sum_t;
  typedef logic signed [MarginalSumWidth-1:0] marginal_sum_t;

  // read stage
  difference_t difference_q;

  // Every lane keeps its own copy of its strength, so that each copy drives one product. Lanes
  // of the same table phase hold equal copies, which must stay apart in synthesis.
  (* dont_touch = "true" *) strength_t strength_q;

  // message stage
  product_t product_q;
  msg_t c2v_q[SideEdges];

  // sum stage
  marginal_t effective_q;
  message_sum_t total_q;
  message_sum_t others_q[SideEdges];

  // write stage
  msg_t v2c_q[SideEdges];
  logic decision_q;

  scaled_t scaled;
  prior_sum_t prior_sum;
  marginal_sum_t marginal_sum;
  message_sum_t others[SideEdges];
  marginal_sum_t sent[SideEdges];

  // distance of the stored marginal from the prior
  always_ff @(posedge clk) begin
    if (read_valid) begin
      difference_q <= difference_t'(read_marginal) - difference_t'(read_prior);
    end
  end

  always_ff @(posedge clk) begin
    strength_q <= read_strength;
  end

  // memory term and incoming messages
  always_ff @(posedge clk) begin
    if (message_valid) begin
      product_q <= product_t'(strength_q) * product_t'(difference_q);
      for (int unsigned side = 0; side < SideEdges; side++) begin
        c2v_q[side] <= message_sides[side] ? message_c2v[side] : '0;
      end
    end
  end

  // The rounding constant of (g x (Q - P) + 4) >>> 3 enters here as a carry into the prior sum,
  // because it only adds bit 2 of the product to the shifted product.
  assign scaled = product_q[ProductWidth-1:MemoryShift];
  assign prior_sum = prior_sum_t'(sum_prior) + prior_sum_t'(scaled) +
      prior_sum_t'({1'b0, product_q[MemoryShift-1]});

  assign others[0] = message_sum_t'(c2v_q[1]) + message_sum_t'(c2v_q[2]);
  assign others[1] = message_sum_t'(c2v_q[0]) + message_sum_t'(c2v_q[2]);
  assign others[2] = message_sum_t'(c2v_q[0]) + message_sum_t'(c2v_q[1]);

  // effective prior and message sums
  always_ff @(posedge clk) begin
    if (sum_valid) begin
      effective_q <= sum_zero ? marginal_t'(sum_prior) : sat_marginal(
          (MarginalWidth + 7)'(prior_sum)
      );
      total_q <= others[SideEdges-1] + message_sum_t'(c2v_q[SideEdges-1]);
      others_q <= others;
    end
  end

  // Each outgoing message adds the other sides' messages to the effective prior instead of
  // taking the incoming one off the saturated marginal. Both give 31 in size whenever the
  // marginal saturates, because no message exceeds 31, and they agree everywhere else.
  assign marginal_sum   = marginal_sum_t'(effective_q) + marginal_sum_t'(total_q);
  assign write_marginal = sat_marginal((MarginalWidth + 7)'(marginal_sum));

  for (genvar side = 0; side < SideEdges; side++) begin : g_side
    assign sent[side] = marginal_sum_t'(effective_q) + marginal_sum_t'(others_q[side]);
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      for (int unsigned side = 0; side < SideEdges; side++) begin
        v2c_q[side] <= write_sides[side] ? sat_msg((MarginalWidth + 3)'(sent[side])) : '0;
      end
      decision_q <= write_present && write_marginal < 0;
    end
  end

  assign v2c_msg  = v2c_q;
  assign decision = decision_q;

endmodule
