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

  // round counts
  for (genvar t = 0; t < Types; t++) begin : g_type
    rounds_t rounds;
    count_t covered_plus;
    count_t sent_plus;
    count_t sent_plus_one;
    logic [RecordRoundsWidth:0] rounds_one;
    count_t sent_next;
    count_t cleared;

    assign rounds = record_valid[t] ? record[t][RecordRoundsLsb+:RecordRoundsWidth] : '0;
    assign failed[t] = record_valid[t] && record[t][RecordFailedBit];

    // sums for a clear are formed ahead of the late counted and clear selects
    assign covered_plus = covered_q[t] + count_t'(rounds);
    assign sent_plus = sent_q[t] + count_t'(rounds);
    assign rounds_one = {1'b0, rounds} + 1'b1;
    assign sent_plus_one = sent_q[t] + count_t'(rounds_one);
    assign sent_next = sent.counted[t] ? sent_q[t] + 1'b1 : sent_q[t];
    assign cleared = sent.counted[t] ? sent_plus_one : sent_plus;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sent_q[t] <= '0;
        covered_q[t] <= '0;
      end else begin
        sent_q[t] <= sent_next;
        covered_q[t] <= clear ? cleared : covered_plus;
      end
    end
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
