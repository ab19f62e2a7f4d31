module sar_csr_counter #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic increment,
    output logic [WIDTH-1:0] value
);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      value <= '0;
    end else if (increment && value != '1) begin
      value <= value + 1'b1;
    end
  end

endmodule
