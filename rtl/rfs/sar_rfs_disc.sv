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

  // A sample splits into a signed high byte and an unsigned low byte. The low byte is below 2^8,
  // so its product with a weight fits the partial width as well.
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned PartialWidth = WeightWidth + ByteWidth;
  localparam int unsigned ProductWidth = WeightWidth + SampleWidth;
  localparam int unsigned SumWidth = ProductWidth + 2;

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [ThresholdWidth-1:0] threshold_t;
  typedef logic signed [PartialWidth-1:0] partial_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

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
  partial_t partial_i_high_q;
  partial_t partial_i_low_q;
  partial_t partial_q_high_q;
  partial_t partial_q_low_q;
  threshold_t partial_threshold_q;

  // product stage
  logic product_valid_q;
  qubit_t product_qubit_q;
  product_t product_i_q;
  product_t product_q_q;
  threshold_t product_threshold_q;

  // result stage
  logic result_valid_q;
  qubit_t result_qubit_q;
  logic result_bit_q;

  logic signed [ByteWidth:0] i_high;
  logic signed [ByteWidth:0] i_low;
  logic signed [ByteWidth:0] q_high;
  logic signed [ByteWidth:0] q_low;
  sum_t sum_i;
  sum_t sum_q;
  sum_t sum_threshold;
  sum_t save_sum;
  sum_t save_carry;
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
  assign i_high = (ByteWidth + 1)'(operand_i_q >>> ByteWidth);
  assign i_low  = {1'b0, operand_i_q[ByteWidth-1:0]};
  assign q_high = (ByteWidth + 1)'(operand_q_q >>> ByteWidth);
  assign q_low  = {1'b0, operand_q_q[ByteWidth-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_valid_q <= 1'b0;
    end else begin
      partial_valid_q <= operand_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    partial_qubit_q <= operand_qubit_q;
    partial_i_high_q <= PartialWidth'(weight_i_q) * PartialWidth'(i_high);
    partial_i_low_q <= PartialWidth'(weight_i_q) * PartialWidth'(i_low);
    partial_q_high_q <= PartialWidth'(weight_q_q) * PartialWidth'(q_high);
    partial_q_low_q <= PartialWidth'(weight_q_q) * PartialWidth'(q_low);
    partial_threshold_q <= operand_threshold_q;
  end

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
    product_i_q <= (ProductWidth'(partial_i_high_q) <<< ByteWidth) + ProductWidth'(partial_i_low_q);
    product_q_q <= (ProductWidth'(partial_q_high_q) <<< ByteWidth) + ProductWidth'(partial_q_low_q);
    product_threshold_q <= partial_threshold_q;
  end

  // The sum of the products less the threshold goes through one carry-save row and one adder, so
  // that the compare does not chain a second carry path. The sign of the difference is the bit.
  assign sum_i = SumWidth'(product_i_q);
  assign sum_q = SumWidth'(product_q_q);
  assign sum_threshold = ~SumWidth'(product_threshold_q);
  assign save_sum = sum_i ^ sum_q ^ sum_threshold;
  assign save_carry = ((sum_i & sum_q) | (sum_i & sum_threshold) | (sum_q & sum_threshold)) <<< 1;
  assign difference = save_sum + save_carry + SumWidth'(1);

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
