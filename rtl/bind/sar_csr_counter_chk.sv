module sar_csr_counter_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic increment,
    input logic [WIDTH-1:0] value
);

  a_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) value == '1 && !clear |=> value == '1)
  else $error("counter left saturation");

  a_counts_increment :
  assert property (@(posedge clk) disable iff (!rst_n)
      increment && !clear && value != '1 |=> value == $past(
      value
  ) + 1'b1)
  else $error("increment lost");

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> value == '0)
  else $error("counter not cleared");

endmodule
