module sar_rfs_round
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sar_rfs_res_if.sink   result,
    sar_rfs_pend_if.round pending,
    sar_rfs_sent_if.round sent,
    sar_rfs_cnt_if.round  counters,

    output logic                m_syn_x_tvalid,
    input  logic                m_syn_x_tready,
    output logic [SynWidth-1:0] m_syn_x_tdata,
    output logic                m_syn_z_tvalid,
    input  logic                m_syn_z_tready,
    output logic [SynWidth-1:0] m_syn_z_tdata
);

  localparam int unsigned CheckCountWidth = $clog2(Checks + 1);
  localparam int unsigned DataCountWidth = $clog2(DataQubits + 1);

  typedef logic [CheckCountWidth-1:0] check_count_t;
  typedef logic [DataCountWidth-1:0] data_count_t;
  typedef logic [MissingWidth-1:0] missing_t;

  // shared data mask
  data_bits_t data_mask_q;
  data_bits_t data_bits_q;
  data_count_t data_missing_q;
  data_bits_t data_hit;
  data_bits_t data_present;
  logic data_clear;

  // per type
  round_bits_t check_hit[Types];
  logic check_clear[Types];
  logic check_duplicate[Types];
  types_t close;
  types_t close_from_data;
  types_t drop;
  types_t take;
  missing_t missing[Types];

  logic [Types-1:0] tvalid;
  logic [Types-1:0] tready;
  logic [SynWidth-1:0] tdata[Types];

  assign m_syn_x_tvalid = tvalid[TypeX];
  assign m_syn_z_tvalid = tvalid[TypeZ];
  assign m_syn_x_tdata = tdata[TypeX];
  assign m_syn_z_tdata = tdata[TypeZ];
  assign tready = {m_syn_z_tready, m_syn_x_tready};

  // result decode
  for (genvar d = 0; d < DataQubits; d++) begin : g_data_hit
    assign data_hit[d] = result.valid && result.qubit == qubit_t'(d);
  end

  // data mask
  assign data_clear   = pending.start || close_from_data != '0;
  assign data_present = data_bits_q & data_mask_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_mask_q <= '0;
      data_missing_q <= data_count_t'(DataQubits);
    end else if (data_clear) begin
      data_mask_q <= data_hit;
      data_missing_q <= data_count_t'(DataQubits) - data_count_t'(data_hit != '0);
    end else begin
      data_mask_q <= data_mask_q | data_hit;
      data_missing_q <= data_missing_q - data_count_t'((data_hit & ~data_mask_q) != '0);
    end
  end

  always_ff @(posedge clk) begin
    data_bits_q <= (data_bits_q & ~data_hit) | (data_hit & {DataQubits{result.bit_value}});
  end

  for (genvar t = 0; t < Types; t++) begin : g_type
    localparam int unsigned Base = (t == TypeX) ? XCheckBase : ZCheckBase;

    round_bits_t mask_q;
    round_bits_t bits_q;
    round_bits_t previous_q;
    check_count_t missing_q;
    logic [RoundIndexWidth-1:0] index_q;
    logic uncounted_q;

    logic head_valid;
    logic head_final;
    logic head_from_data;
    time_t head_deadline;
    time_t past_deadline;
    logic reached;
    logic complete;
    round_bits_t parity;
    round_bits_t round;
    logic full;

    sar_rfs_round_pending u_pending (
        .clk           (clk),
        .rst_n         (rst_n),
        .push          (pending.push && pending.types[t]),
        .final_round   (pending.final_round),
        .from_data     (pending.from_data),
        .deadline      (pending.deadline),
        .pop           (close[t]),
        .flush         (pending.flush),
        .head_valid    (head_valid),
        .head_final    (head_final),
        .head_from_data(head_from_data),
        .head_deadline (head_deadline),
        .room          (pending.room[t])
    );

    // check results of this type
    for (genvar c = 0; c < Checks; c++) begin : g_check_hit
      assign check_hit[t][c] = result.valid && result.qubit == qubit_t'(Base + c);
    end

    // close on completion or deadline, compared modulo 2^16 within the horizon
    assign past_deadline = pending.timer - head_deadline;
    assign reached = !past_deadline[TimeWidth-1];
    assign complete = head_from_data ? data_missing_q == '0 : missing_q == '0;
    assign close[t] = head_valid && (complete || reached);
    assign close_from_data[t] = close[t] && head_from_data;
    assign check_clear[t] = pending.start || (close[t] && !head_from_data);
    assign check_duplicate[t] = (check_hit[t] & mask_q) != '0 && !check_clear[t];

    // round contents
    for (genvar c = 0; c < Checks; c++) begin : g_parity
      localparam data_bits_t Support = check_data(t, c);
      assign parity[c] = ^(data_present & Support);
    end

    assign round = head_from_data ? parity : (mask_q & bits_q) | (~mask_q & previous_q);
    assign missing[t] = head_from_data ? missing_t'(data_missing_q) : missing_t'(missing_q);

    // open round
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mask_q <= '0;
        missing_q <= check_count_t'(Checks);
      end else if (check_clear[t]) begin
        mask_q <= check_hit[t];
        missing_q <= check_count_t'(Checks) - check_count_t'(check_hit[t] != '0);
      end else begin
        mask_q <= mask_q | check_hit[t];
        missing_q <= missing_q - check_count_t'((check_hit[t] & ~mask_q) != '0);
      end
    end

    always_ff @(posedge clk) begin
      bits_q <= (bits_q & ~check_hit[t]) | (check_hit[t] & {Checks{result.bit_value}});
    end

    // run state. A dropped final round still clears the uncounted flag, because it ends the run.
    always_ff @(posedge clk) begin
      if (!rst_n || pending.start) begin
        previous_q <= '0;
        index_q <= '0;
        uncounted_q <= 1'b0;
      end else if (close[t]) begin
        previous_q <= head_final ? '0 : round;
        index_q <= head_final ? '0 : index_q + 1'b1;
        uncounted_q <= !head_final && (uncounted_q || full);
      end
    end

    sar_rfs_round_queue u_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .push       (close[t]),
        .round      (round),
        .final_round(head_final),
        .index      (index_q),
        .full       (full),
        .take       (take[t]),
        .m_tvalid   (tvalid[t]),
        .m_tready   (tready[t]),
        .m_tdata    (tdata[t])
    );

    assign drop[t] = close[t] && full;
    assign sent.counted[t] = close[t] && !full && !uncounted_q;
  end

  assign pending.idle = !g_type[TypeX].head_valid && !g_type[TypeZ].head_valid;
  assign sent.overrun = drop;

  // counter events
  missing_t missing_both;

  assign missing_both = missing[TypeX] + missing[TypeZ];

  always_comb begin
    unique case (close)
      2'b00:   counters.missing = '0;
      2'b01:   counters.missing = missing[TypeX];
      2'b10:   counters.missing = missing[TypeZ];
      default: counters.missing = missing_both;
    endcase
  end

  assign counters.duplicate = check_duplicate[TypeX] || check_duplicate[TypeZ] ||
      ((data_hit & data_mask_q) != '0 && !data_clear);
  assign counters.rounds = take;
  assign counters.overrun = drop;

endmodule
