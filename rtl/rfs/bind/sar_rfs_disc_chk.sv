module sar_rfs_disc_chk
  import sar_rfs_pkg::*;
#(
    parameter int unsigned QubitFieldWidth = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_iq_tvalid,
    input logic [QubitFieldWidth-1:0] beat_qubit,

    input logic readout_en,
    input logic table_req,

    input logic   result_valid,
    input qubit_t result_qubit,
    input logic   result_bit,

    input logic iq,
    input logic iq_drop,

    input logic                             operand_valid,
    input logic signed [   SampleWidth-1:0] operand_i,
    input logic signed [   SampleWidth-1:0] operand_q,
    input logic signed [   WeightWidth-1:0] weight_i,
    input logic signed [   WeightWidth-1:0] weight_q,
    input logic signed [ThresholdWidth-1:0] operand_threshold
);

  localparam int unsigned Latency = ResultLatency - 1;
  localparam int unsigned BitLatency = 3;

  logic accepted;
  logic dropped;
  logic expected_bit;
  logic [Latency-1:0] beat_pipe;
  qubit_t qubit_pipe[Latency];

  assign accepted = rst_n && s_iq_tvalid && readout_en && beat_qubit < QubitFieldWidth'(Qubits);
  assign dropped  = rst_n && s_iq_tvalid && !accepted;

  // exact reference of the compare
  always_comb begin
    longint sum;
    sum = longint'(weight_i) * longint'(operand_i) + longint'(weight_q) * longint'(operand_q);
    expected_bit = sum >= longint'(operand_threshold);
  end

  // taken beats in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_pipe <= '0;
    end else begin
      beat_pipe <= {beat_pipe[Latency-2:0], accepted};
    end
  end

  always_ff @(posedge clk) begin
    qubit_pipe[0] <= beat_qubit[QubitWidth-1:0];
    for (int unsigned s = 1; s < Latency; s++) begin
      qubit_pipe[s] <= qubit_pipe[s-1];
    end
  end

  // window and readout never meet
  a_window_closed :
  assert property (@(posedge clk) disable iff (!rst_n) table_req |-> !readout_en)
  else $error("table window accessed while readout is enabled");

  // counters
  a_count_iq :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |=> iq && !iq_drop)
  else $error("discriminated beat not counted in the next cycle");

  a_count_drop :
  assert property (@(posedge clk) disable iff (!rst_n) dropped |=> iq_drop && !iq)
  else $error("dropped beat not counted in the next cycle");

  a_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !accepted && !dropped |=> !iq && !iq_drop)
  else $error("beat counted without a beat");

  // results
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == beat_pipe[Latency-1])
  else $error("result valid %b, expected %b", result_valid, beat_pipe[Latency-1]);

  a_result_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> ##Latency result_valid)
  else $error("no result %0d cycles after a discriminated beat", Latency);

  a_result_qubit :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result_qubit == qubit_pipe[Latency-1] && result_qubit < QubitWidth'(Qubits))
  else $error("result for qubit %0d, expected %0d", result_qubit, qubit_pipe[Latency-1]);

  a_result_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      operand_valid |-> ##BitLatency result_bit == $past(
      expected_bit, BitLatency
  ))
  else $error("result bit %b differs from the compare", result_bit);

endmodule
