module sar_bpd_csr_counter #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             cleared,
    input  logic             increment,
    output logic [WIDTH-1:0] value
);

  localparam int unsigned LowWidth = WIDTH / 2;
  localparam int unsigned HighWidth = WIDTH - LowWidth;

  logic [ LowWidth-1:0] low_q;
  logic [HighWidth-1:0] high_q;
  logic                 low_full;
  logic                 saturated;

  // The halves increment in parallel and the low half's all-ones test selects the carry, so no
  // path runs through a full-width incrementer.
  assign low_full  = low_q == '1;
  assign saturated = low_full && high_q == '1;

  // A clear reaches the counter in the cycle after its write. The counter then reads zero and
  // counts on from zero, as if the clear had taken effect at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q  <= '0;
      high_q <= '0;
    end else if (cleared) begin
      low_q  <= LowWidth'(increment);
      high_q <= '0;
    end else if (increment && !saturated) begin
      low_q <= low_q + 1'b1;
      if (low_full) begin
        high_q <= high_q + 1'b1;
      end
    end
  end

  assign value = cleared ? '0 : {high_q, low_q};

endmodule
