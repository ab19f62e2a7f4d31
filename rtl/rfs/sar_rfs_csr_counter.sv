module sar_rfs_csr_counter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned STEP_WIDTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [STEP_WIDTH-1:0] step,
    output logic [WIDTH-1:0] value
);

  localparam int unsigned LowWidth = STEP_WIDTH + 1;
  localparam int unsigned HighWidth = WIDTH - LowWidth;

  logic [ LowWidth-1:0] low;
  logic [HighWidth-1:0] high;
  logic [   LowWidth:0] low_sum;
  logic [HighWidth-1:0] high_next;
  logic                 carry;
  logic                 high_full;

  assign low = value[LowWidth-1:0];
  assign high = value[WIDTH-1:LowWidth];

  // The step only goes through an adder one bit wider than itself. Its carry selects the
  // incremented upper part, which is formed from the register alone, and saturates the counter
  // when that part is already all ones.
  assign low_sum = {1'b0, low} + (LowWidth + 1)'(step);
  assign carry = low_sum[LowWidth];
  assign high_next = high + 1'b1;
  assign high_full = high == '1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      value <= '0;
    end else if (carry && high_full) begin
      value <= '1;
    end else begin
      value[LowWidth-1:0] <= low_sum[LowWidth-1:0];
      if (carry) begin
        value[WIDTH-1:LowWidth] <= high_next;
      end
    end
  end

endmodule
