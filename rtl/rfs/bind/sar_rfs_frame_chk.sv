module sar_rfs_frame_chk
  import sar_rfs_pkg::*;
#(
    localparam int unsigned UpperWidth = RoundCountWidth - RecordRoundsWidth
) (
    input logic clk,
    input logic rst_n,

    input types_t                                    record_valid,
    input logic   [Types-1:0][       DataQubits-1:0] flips,
    input types_t                                    record_failed,
    input logic   [Types-1:0][RecordRoundsWidth-1:0] record_rounds,
    input types_t                                    counted,
    input types_t                                    overrun,
    input logic                                      clear_core,
    input logic                                      clear_apb,

    input data_bits_t                       x_frame,
    input data_bits_t                       z_frame,
    input logic                             invalid,
    input logic                             current,
    input logic       [RoundCountWidth-1:0] sent_x,
    input logic       [RoundCountWidth-1:0] covered_x,
    input logic       [RoundCountWidth-1:0] sent_z,
    input logic       [RoundCountWidth-1:0] covered_z,

    input types_t records,
    input types_t failed,
    input logic   invalid_set,

    input logic [Types-1:0][UpperWidth-1:0] sent_upper,
    input logic [Types-1:0][UpperWidth-1:0] sent_upper_next,
    input logic [Types-1:0][UpperWidth-1:0] covered_upper,
    input logic [Types-1:0][UpperWidth-1:0] covered_upper_next
);

  typedef logic [RoundCountWidth-1:0] count_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic clear;
  logic failing;
  data_bits_t x_flips;
  data_bits_t z_flips;
  count_t x_rounds;
  count_t z_rounds;

  assign clear = clear_core || clear_apb;
  assign failing = (record_valid & record_failed) != '0 || overrun != '0;
  assign z_flips = record_valid[TypeX] ? flips[TypeX] : '0;
  assign x_flips = record_valid[TypeZ] ? turn_mask(flips[TypeZ]) : '0;
  assign x_rounds = record_valid[TypeX] ? count_t'(record_rounds[TypeX]) : '0;
  assign z_rounds = record_valid[TypeZ] ? count_t'(record_rounds[TypeZ]) : '0;

  // round counts
  a_sent :
  assert property (1'b1 |=> sent_x == $past(
      sent_x + count_t'(counted[TypeX])
  ) && sent_z == $past(
      sent_z + count_t'(counted[TypeZ])
  ))
  else $error("rounds sent moved without a counted round");

  a_covered :
  assert property (!clear |=> covered_x == $past(
      covered_x + x_rounds
  ) && covered_z == $past(
      covered_z + z_rounds
  ))
  else $error("rounds covered moved without a record");

  a_covered_clear :
  assert property (clear |=> covered_x == sent_x + $past(
      x_rounds
  ) && covered_z == sent_z + $past(
      z_rounds
  ))
  else $error("clear did not set covered to sent");

  a_current :
  assert property (1'b1 |=> current == $past(covered_x == sent_x && covered_z == sent_z))
  else $error("frame current differs from the registered compare");

  // upper parts and their neighbours
  for (genvar t = 0; t < Types; t++) begin : g_type
    a_sent_upper :
    assert property (sent_upper_next[t] == sent_upper[t] + 1'b1)
    else $error("type %0d sent upper %0h, neighbour %0h", t, sent_upper[t], sent_upper_next[t]);

    a_covered_upper :
    assert property (covered_upper_next[t] == covered_upper[t] + 1'b1)
    else
      $error(
          "type %0d covered upper %0h, neighbour %0h", t, covered_upper[t], covered_upper_next[t]
      );
  end

  // frame-invalid
  a_invalid_set :
  assert property (failing |=> invalid)
  else $error("failed record or overrun did not set frame-invalid");

  a_invalid_clear :
  assert property (clear && !failing |=> !invalid)
  else $error("clear did not clear frame-invalid");

  a_invalid_hold :
  assert property (!clear && !failing |=> $stable(invalid))
  else $error("frame-invalid moved by itself");

  // frames
  a_frames :
  assert property (!clear |=> x_frame == $past(
      x_frame ^ x_flips
  ) && z_frame == $past(
      z_frame ^ z_flips
  ))
  else $error("frame differs from the flips applied");

  a_frames_clear :
  assert property (clear && record_valid == '0 |=> x_frame == '0 && z_frame == '0)
  else $error("frames not zero after a clear");

  a_frames_clear_record :
  assert property (clear |=> x_frame == $past(x_flips) && z_frame == $past(z_flips))
  else $error("record of a clear cycle not applied after the clear");

  // counter events
  a_records :
  assert property (records == record_valid && failed == (record_valid & record_failed))
  else $error("record counter events differ from the records taken");

  a_invalid_event :
  assert property (invalid_set == failing)
  else $error("invalid_set differs from the failed records and overruns");

endmodule
