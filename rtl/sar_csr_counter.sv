module sar_csr_counter #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic increment,
    output logic [WIDTH-1:0] value
);

  localparam int unsigned LowWidth = WIDTH >> 1;
  localparam int unsigned HighWidth = WIDTH - LowWidth;
  localparam logic [LowWidth-1:0] LowBelowFull = {{(LowWidth - 1) {1'b1}}, 1'b0};
  localparam logic [HighWidth-1:0] HighBelowFull = {{(HighWidth - 1) {1'b1}}, 1'b0};

  logic [ LowWidth-1:0] low;
  logic [HighWidth-1:0] high;
  logic                 low_full_q;
  logic                 high_full_q;
  logic                 step;
  logic                 carry;

  assign low   = value[LowWidth-1:0];
  assign high  = value[WIDTH-1:LowWidth];

  // Registered all-ones flags of the two halves give the saturation test and the carry into the
  // upper half, so that no path runs through the full-width adder. The flags are taken again from
  // the value in every cycle without an increment.
  assign step  = increment && !(low_full_q && high_full_q);
  assign carry = step && low_full_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      value <= '0;
      low_full_q <= 1'b0;
      high_full_q <= 1'b0;
    end else begin
      if (step) begin
        value[LowWidth-1:0] <= low + 1'b1;
      end
      if (carry) begin
        value[WIDTH-1:LowWidth] <= high + 1'b1;
      end
      low_full_q  <= step ? low == LowBelowFull : low == '1;
      high_full_q <= carry ? high == HighBelowFull : high == '1;
    end
  end

endmodule
