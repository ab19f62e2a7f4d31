module sar_rfs_frame
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_rec_x_tvalid,
    input logic [RecordWidth-1:0] s_rec_x_tdata,
    input logic                   s_rec_z_tvalid,
    input logic [RecordWidth-1:0] s_rec_z_tdata,

    sar_rfs_sent_if.frame sent,
    sar_rfs_frm_if.frame  frame,
    sar_rfs_cnt_if.frame  counters
);

  typedef logic [RoundCountWidth-1:0] count_t;
  typedef logic [RecordRoundsWidth-1:0] rounds_t;

  logic [RecordWidth-1:0] record[Types];
  types_t record_valid;
  types_t failed;
  logic clear;

  data_bits_t x_frame_q;
  data_bits_t z_frame_q;
  data_bits_t x_flips;
  data_bits_t z_flips;
  logic invalid_q;
  logic current_q;
  count_t sent_q[Types];
  count_t covered_q[Types];

  assign record[TypeX] = s_rec_x_tdata;
  assign record[TypeZ] = s_rec_z_tdata;
  assign record_valid = {s_rec_z_tvalid, s_rec_x_tvalid};
  assign clear = frame.clear_core || frame.clear_apb;

  // the X-type decoder flips the Z frame in patch numbering, the Z-type decoder the X frame
  // through the turn
  for (genvar q = 0; q < DataQubits; q++) begin : g_turn
    assign z_flips[q] = s_rec_x_tvalid && s_rec_x_tdata[q];
    assign x_flips[turn_qubit(q)] = s_rec_z_tvalid && s_rec_z_tdata[q];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_frame_q <= '0;
      z_frame_q <= '0;
    end else if (clear) begin
      x_frame_q <= x_flips;
      z_frame_q <= z_flips;
    end else begin
      x_frame_q <= x_frame_q ^ x_flips;
      z_frame_q <= z_frame_q ^ z_flips;
    end
  end

  // The counts take small steps from late inputs (a record's rounds from the port, a counted
  // round, a clear). Each count keeps its upper part and that part plus one in registers, so a
  // step only runs through a 6-bit adder whose carry picks one of the two.
  localparam int unsigned LowWidth = RecordRoundsWidth;
  localparam int unsigned UpperWidth = RoundCountWidth - LowWidth;

  typedef logic [LowWidth-1:0] low_t;
  typedef logic [UpperWidth-1:0] upper_t;
  typedef logic [LowWidth:0] step_t;

  for (genvar t = 0; t < Types; t++) begin : g_type
    rounds_t rounds;
    step_t sent_sum;
    step_t covered_sum;
    step_t cleared_sum;

    low_t sent_low_q;
    upper_t sent_upper_q;
    upper_t sent_upper_next_q;
    low_t covered_low_q;
    upper_t covered_upper_q;
    upper_t covered_upper_next_q;

    assign rounds = record_valid[t] ? record[t][RecordRoundsLsb+:RecordRoundsWidth] : '0;
    assign failed[t] = record_valid[t] && record[t][RecordFailedBit];

    assign sent_sum = {1'b0, sent_low_q} + step_t'(sent.counted[t]);
    assign covered_sum = {1'b0, covered_low_q} + step_t'(rounds);
    assign cleared_sum = {1'b0, sent_low_q} + step_t'(rounds) + step_t'(sent.counted[t]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sent_low_q <= '0;
        sent_upper_q <= '0;
        sent_upper_next_q <= upper_t'(1);
        covered_low_q <= '0;
        covered_upper_q <= '0;
        covered_upper_next_q <= upper_t'(1);
      end else begin
        sent_low_q <= sent_sum[LowWidth-1:0];
        if (sent_sum[LowWidth]) begin
          sent_upper_q <= sent_upper_next_q;
          sent_upper_next_q <= sent_upper_next_q + 1'b1;
        end

        // a clear sets covered to sent and its step, then adds the record of the same cycle
        if (clear) begin
          covered_low_q <= cleared_sum[LowWidth-1:0];
          if (cleared_sum[LowWidth]) begin
            covered_upper_q <= sent_upper_next_q;
            covered_upper_next_q <= sent_upper_next_q + 1'b1;
          end else begin
            covered_upper_q <= sent_upper_q;
            covered_upper_next_q <= sent_upper_next_q;
          end
        end else begin
          covered_low_q <= covered_sum[LowWidth-1:0];
          if (covered_sum[LowWidth]) begin
            covered_upper_q <= covered_upper_next_q;
            covered_upper_next_q <= covered_upper_next_q + 1'b1;
          end
        end
      end
    end

    assign sent_q[t] = {sent_upper_q, sent_low_q};
    assign covered_q[t] = {covered_upper_q, covered_low_q};
  end

  // flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      invalid_q <= 1'b0;
      current_q <= 1'b0;
    end else begin
      invalid_q <= (invalid_q && !clear) || failed != '0 || sent.overrun != '0;
      current_q <= covered_q[TypeX] == sent_q[TypeX] && covered_q[TypeZ] == sent_q[TypeZ];
    end
  end

  assign frame.x_frame = x_frame_q;
  assign frame.z_frame = z_frame_q;
  assign frame.invalid = invalid_q;
  assign frame.current = current_q;
  assign frame.sent_x = sent_q[TypeX];
  assign frame.sent_z = sent_q[TypeZ];
  assign frame.covered_x = covered_q[TypeX];
  assign frame.covered_z = covered_q[TypeZ];

  assign counters.records = record_valid;
  assign counters.failed = failed;
  assign counters.invalid_set = failed != '0 || sent.overrun != '0;

  logic unused;
  assign unused = ^{
    s_rec_x_tdata[RecordWidth-1:RecordRoundsLsb+RecordRoundsWidth],
    s_rec_x_tdata[RecordRoundsLsb-1:RecordFailedBit+1],
    s_rec_x_tdata[RecordFailedBit-1:DataQubits],
    s_rec_z_tdata[RecordWidth-1:RecordRoundsLsb+RecordRoundsWidth],
    s_rec_z_tdata[RecordRoundsLsb-1:RecordFailedBit+1],
    s_rec_z_tdata[RecordFailedBit-1:DataQubits]
  };

endmodule
