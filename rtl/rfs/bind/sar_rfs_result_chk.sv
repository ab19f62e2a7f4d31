module sar_rfs_result_chk
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   result_valid,
    input qubit_t result_qubit,
    input logic   result_bit,

    input logic       cond_valid,
    input logic       cond_group,
    input qubit_t     cond_operand,
    input frame_sel_e cond_frame,
    input logic       cond_ready,
    input logic       cond_value,
    input logic       cond_consume,
    input logic       cond_start,

    input data_bits_t x_frame,
    input data_bits_t z_frame,

    input logic                  group_we,
    input logic [GroupWidth-1:0] group_index,
    input logic [           3:0] group_word,
    input logic [          31:0] group_wdata,
    input logic [          31:0] group_rdata,

    input qubit_bits_t              fresh,
    input qubit_bits_t              bits,
    input qubit_bits_t              mask     [Groups],
    input logic        [Groups-1:0] all_fresh,
    input logic        [Groups-1:0] parity
);

  localparam int unsigned WordWidth = 32;

  qubit_bits_t written;
  qubit_bits_t read_mask;
  qubit_bits_t cleared;
  logic [GroupWidth-1:0] group;
  logic expected_ready;
  logic expected_value;
  logic [WordWidth-1:0] expected_rdata;
  logic [Groups-1:0] expected_all_fresh;
  logic [Groups-1:0] expected_parity;

  assign group = cond_operand[GroupWidth-1:0];

  always_comb begin
    written   = '0;
    read_mask = '0;
    if (result_valid && result_qubit < QubitWidth'(Qubits)) begin
      written[result_qubit] = 1'b1;
    end
    if (cond_group) begin
      read_mask = mask[group];
    end else if (cond_operand < QubitWidth'(Qubits)) begin
      read_mask[cond_operand] = 1'b1;
    end
    cleared = cond_start ? '1 : cond_consume ? read_mask : '0;
  end

  // reference of the condition
  always_comb begin
    expected_ready = (read_mask & ~fresh) == '0 && (cond_group || cond_operand < QubitWidth'(Qubits));
    expected_value = ^(bits & read_mask);
    if (cond_group && cond_frame == FrameX) begin
      expected_value ^= ^(x_frame & mask[group][DataQubits-1:0]);
    end
    if (cond_group && cond_frame == FrameZ) begin
      expected_value ^= ^(z_frame & mask[group][DataQubits-1:0]);
    end
  end

  // word k of a mask, bits past the last qubit read zero
  function automatic logic [WordWidth-1:0] word_of(qubit_bits_t bits_in, logic [3:0] word);
    logic [WordWidth-1:0] value;
    value = '0;
    for (int unsigned b = 0; b < WordWidth; b++) begin
      if (WordWidth * word + b < Qubits) begin
        value[b] = bits_in[WordWidth*word+b];
      end
    end
    return value;
  endfunction

  always_comb begin
    expected_rdata = word_of(mask[group_index], group_word);
    for (int unsigned g = 0; g < Groups; g++) begin
      expected_all_fresh[g] = (mask[g] & ~fresh) == '0;
      expected_parity[g] = ^(bits & mask[g]);
    end
  end

  // condition answer
  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cond_ready |-> cond_valid)
  else $error("condition ready without a condition");

  a_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n) cond_valid |-> cond_ready == expected_ready)
  else $error("condition ready %b, fresh flags give %b", cond_ready, expected_ready);

  a_value_exact :
  assert property (@(posedge clk) disable iff (!rst_n) cond_ready |-> cond_value == expected_value)
  else $error("condition value %b, expected %b", cond_value, expected_value);

  a_consume_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cond_consume |-> cond_valid && cond_ready)
  else $error("consume of a condition that is not ready");

  // fresh flags
  a_consume_clears :
  assert property (@(posedge clk) disable iff (!rst_n) cond_consume |=> (fresh & $past(
      read_mask & ~written
  )) == '0)
  else $error("consumed qubit still fresh without a new result");

  a_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n) cond_start |=> (fresh & ~$past(
      written
  )) == '0)
  else $error("qubit fresh after a start without a new result");

  a_result_lands :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> fresh[$past(
      result_qubit
  )] && bits[$past(
      result_qubit
  )] == $past(
      result_bit
  ))
  else $error("result for qubit %0d not stored", $past(result_qubit));

  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_qubit < QubitWidth'(Qubits))
  else $error("result for qubit %0d", result_qubit);

  a_fresh_rises :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (fresh & ~$past(
      fresh
  ) & ~$past(
      written
  )) == '0)
  else $error("fresh flag set without a result");

  a_fresh_falls :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (~fresh & $past(
      fresh & ~cleared
  )) == '0)
  else $error("fresh flag cleared without a consume or a start");

  a_bits_kept :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ((bits ^ $past(
      bits
  )) & ~$past(
      written
  )) == '0)
  else $error("bit changed without a result");

  // registered group conditions follow the store
  a_group_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      all_fresh == expected_all_fresh && parity == expected_parity)
  else
    $error(
        "group flags %b parity %b, store gives %b and %b",
        all_fresh,
        parity,
        expected_all_fresh,
        expected_parity
    );

  // group window
  a_group_read :
  assert property (@(posedge clk) disable iff (!rst_n) group_rdata == expected_rdata)
  else
    $error(
        "group %0d word %0d reads %h, mask holds %h",
        group_index,
        group_word,
        group_rdata,
        expected_rdata
    );

  // a group write lands one cycle after its access
  a_group_write :
  assert property (@(posedge clk) disable iff (!rst_n) group_we |-> ##2 word_of(
      mask[$past(group_index, 2)], $past(group_word, 2)
  ) == $past(
      group_wdata & word_of('1, group_word), 2
  ))
  else $error("group %0d word %0d not written", $past(group_index, 2), $past(group_word, 2));

endmodule
