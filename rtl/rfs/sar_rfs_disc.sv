module sar_rfs_disc
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               s_iq_tvalid,
    input logic [IqWidth-1:0] s_iq_tdata,

    sar_rfs_res_if.disc result,
    sar_rfs_tab_if.disc table_win,
    sar_rfs_cnt_if.disc counters
);

  // beat fields
  localparam int unsigned QubitFieldWidth = 16;
  localparam int unsigned ILsb = 32;
  localparam int unsigned QLsb = 48;

  // The products, their sum and the difference from the threshold are all kept to this width, so
  // that the carry-save vectors stay exact when they are added modulo 2^SumWidth.
  localparam int unsigned SumWidth = WeightWidth + SampleWidth + 2;
  localparam int unsigned Rows = SampleWidth + 1;
  localparam int unsigned Vectors = 3 * Rows - 4;

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [ThresholdWidth-1:0] threshold_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef struct packed {
    sum_t sum;
    sum_t carry;
  } save_t;

  // one row of 3:2 compressors
  function automatic save_t compress(sum_t a, sum_t b, sum_t c);
    compress.sum   = a ^ b ^ c;
    compress.carry = ((a & b) | (a & c) | (b & c)) <<< 1;
  endfunction

  // The rows are the weight ANDed with each sample bit. The sign bit weighs -2^15, so its row is
  // inverted and the one that completes the negation is added as a row of its own. Each compressor
  // takes the three oldest vectors and appends its sum and carry. In this order the 17 rows reduce
  // to two vectors in six levels.
  function automatic save_t multiply(weight_t weight, sample_t sample);
    sum_t  vectors[Vectors];
    save_t level;

    for (int unsigned j = 0; j < SampleWidth; j++) begin
      vectors[j] = {SumWidth{sample[j]}} & (SumWidth'(weight) <<< j);
    end
    vectors[SampleWidth-1] = ~vectors[SampleWidth-1];
    vectors[SampleWidth]   = SumWidth'(1);

    for (int unsigned k = 0; k < Rows - 2; k++) begin
      level = compress(vectors[3*k], vectors[3*k+1], vectors[3*k+2]);
      vectors[Rows+2*k] = level.sum;
      vectors[Rows+2*k+1] = level.carry;
    end
    return '{sum: vectors[Vectors-2], carry: vectors[Vectors-1]};
  endfunction

  sar_ram_if #(
      .WIDTH(32),
      .DEPTH(Qubits)
  ) weights ();

  sar_ram_if #(
      .WIDTH(32),
      .DEPTH(Qubits)
  ) thresholds ();

  logic [QubitFieldWidth-1:0] beat_qubit;
  logic beat_taken;
  logic beat_accepted;
  logic table_half_q;

  // beat stage
  logic beat_valid_q;
  qubit_t beat_qubit_q;
  sample_t beat_i_q;
  sample_t beat_q_q;
  logic iq_q;
  logic iq_drop_q;

  // operand stage
  logic operand_valid_q;
  qubit_t operand_qubit_q;
  sample_t operand_i_q;
  sample_t operand_q_q;
  weight_t weight_i_q;
  weight_t weight_q_q;
  threshold_t operand_threshold_q;

  // partial product stage
  logic partial_valid_q;
  qubit_t partial_qubit_q;
  save_t partial_i_q;
  save_t partial_q_q;
  threshold_t partial_threshold_q;

  // product stage
  logic product_valid_q;
  qubit_t product_qubit_q;
  save_t product_difference_q;

  // result stage
  logic result_valid_q;
  qubit_t result_qubit_q;
  logic result_bit_q;

  save_t save_products;
  save_t save_threshold;
  save_t save_mixed;
  save_t save_difference;
  sum_t difference;
  logic unused;

  assign unused = ^s_iq_tdata[ILsb-1:QubitFieldWidth];

  // accept or drop
  assign beat_qubit = s_iq_tdata[QubitFieldWidth-1:0];
  assign beat_taken = s_iq_tvalid && rst_n;
  assign beat_accepted = beat_taken && table_win.readout_en &&
      beat_qubit < QubitFieldWidth'(Qubits);

  // Both tables are read straight from the beat, because the window is only open while readout is
  // disabled and a beat reads only while it is enabled.
  assign weights.req = beat_accepted || (table_win.req && !table_win.readout_en &&
                                         !table_win.addr[0]);
  assign weights.we = table_win.we && !table_win.readout_en;
  assign weights.addr = table_win.readout_en ? beat_qubit[QubitWidth-1:0] :
      table_win.addr[QubitWidth:1];
  assign weights.wdata = table_win.wdata;

  assign thresholds.req = beat_accepted || (table_win.req && !table_win.readout_en &&
                                            table_win.addr[0]);
  assign thresholds.we = table_win.we && !table_win.readout_en;
  assign thresholds.addr = table_win.readout_en ? beat_qubit[QubitWidth-1:0] :
      table_win.addr[QubitWidth:1];
  assign thresholds.wdata = table_win.wdata;

  sar_ram_sp #(
      .WIDTH(32),
      .DEPTH(Qubits)
  ) u_weights (
      .clk (clk),
      .port(weights.mem)
  );

  sar_ram_sp #(
      .WIDTH(32),
      .DEPTH(Qubits)
  ) u_thresholds (
      .clk (clk),
      .port(thresholds.mem)
  );

  // window read data
  always_ff @(posedge clk) begin
    if (table_win.req && !table_win.we) begin
      table_half_q <= table_win.addr[0];
    end
  end

  assign table_win.rdata = table_half_q ? thresholds.rdata : weights.rdata;

  // beat stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      iq_q <= 1'b0;
      iq_drop_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_accepted;
      iq_q <= beat_accepted;
      iq_drop_q <= beat_taken && !beat_accepted;
    end
  end

  always_ff @(posedge clk) begin
    beat_qubit_q <= beat_qubit[QubitWidth-1:0];
    beat_i_q <= s_iq_tdata[ILsb+:SampleWidth];
    beat_q_q <= s_iq_tdata[QLsb+:SampleWidth];
  end

  assign counters.iq = iq_q;
  assign counters.iq_drop = iq_drop_q;

  // operand stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= beat_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    operand_qubit_q <= beat_qubit_q;
    operand_i_q <= beat_i_q;
    operand_q_q <= beat_q_q;
    weight_i_q <= weights.rdata[WeightWidth-1:0];
    weight_q_q <= weights.rdata[2*WeightWidth-1:WeightWidth];
    operand_threshold_q <= thresholds.rdata;
  end

  // partial product stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_valid_q <= 1'b0;
    end else begin
      partial_valid_q <= operand_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    partial_qubit_q <= operand_qubit_q;
    partial_i_q <= multiply(weight_i_q, operand_i_q);
    partial_q_q <= multiply(weight_q_q, operand_q_q);
    partial_threshold_q <= operand_threshold_q;
  end

  // The threshold joins the four product vectors as its inverse plus one. The carry-propagate
  // adder is left to the result stage, because after the compressors it missed the clock here.
  assign save_products = compress(partial_i_q.sum, partial_i_q.carry, partial_q_q.sum);
  assign save_threshold = compress(
      partial_q_q.carry, ~SumWidth'(partial_threshold_q), SumWidth'(1)
  );
  assign save_mixed = compress(save_products.sum, save_products.carry, save_threshold.sum);
  assign save_difference = compress(save_mixed.sum, save_mixed.carry, save_threshold.carry);

  // product stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= partial_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    product_qubit_q <= partial_qubit_q;
    product_difference_q <= save_difference;
  end

  // the sign of the difference decides
  assign difference = product_difference_q.sum + product_difference_q.carry;

  // result stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= product_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    result_qubit_q <= product_qubit_q;
    result_bit_q   <= !difference[SumWidth-1];
  end

  assign result.valid = result_valid_q;
  assign result.qubit = result_qubit_q;
  assign result.bit_value = result_bit_q;

endmodule
