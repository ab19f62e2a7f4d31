module sar_rfs_result
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sar_rfs_res_if.sink    result,
    sar_rfs_cond_if.result cond,
    sar_rfs_frm_if.result  frame,
    sar_rfs_grp_if.result  groups
);

  localparam int unsigned WordWidth = 32;
  localparam int unsigned WordIndexWidth = 4;
  localparam int unsigned PaddedWidth = (1 << WordIndexWidth) * WordWidth;

  typedef logic [PaddedWidth-1:0] padded_t;

  // result store
  qubit_bits_t fresh_q;
  qubit_bits_t bits_q;
  qubit_bits_t fresh_d;
  qubit_bits_t bits_d;
  qubit_bits_t written;

  // groups and their registered conditions
  qubit_bits_t mask_q[Groups];
  qubit_bits_t mask_d[Groups];
  logic [Groups-1:0] all_fresh_q;
  logic [Groups-1:0] parity_q;
  logic [Groups-1:0] all_fresh_d;
  logic [Groups-1:0] parity_d;
  logic [Groups-1:0] fresh_kept;
  logic [Groups-1:0] fresh_consumed;
  logic [Groups-1:0] fresh_started;

  // frame parity of every group
  logic [Groups-1:0] x_parity;
  logic [Groups-1:0] z_parity;

  logic group_we_q;
  logic [GroupWidth-1:0] group_sel_q;
  logic [3:0] group_word_q;
  logic [WordWidth-1:0] group_wdata_q;

  qubit_bits_t read_mask;
  qubit_bits_t consumed;
  logic [GroupWidth-1:0] cond_group;
  logic qubit_ready;
  logic qubit_value;
  logic frame_parity;
  padded_t padded;

  // result write
  always_comb begin
    for (int unsigned q = 0; q < Qubits; q++) begin
      written[q] = result.valid && result.qubit == QubitWidth'(q);
    end
  end

  assign bits_d = (bits_q & ~written) | ({Qubits{result.bit_value}} & written);

  // what a consume in this cycle clears
  assign cond_group = cond.operand[GroupWidth-1:0];

  always_comb begin
    for (int unsigned q = 0; q < Qubits; q++) begin
      read_mask[q] = cond.operand == QubitWidth'(q);
    end
    if (cond.group) begin
      read_mask = mask_q[cond_group];
    end
  end

  assign consumed = (fresh_q & ~read_mask) | written;

  always_comb begin
    if (cond.start) begin
      fresh_d = written;
    end else if (cond.consume) begin
      fresh_d = consumed;
    end else begin
      fresh_d = fresh_q | written;
    end
  end

  // A group write lands one cycle after its access, which keeps the APB inputs out of the group
  // flag trees. The window is written only while the core is stopped, so no condition sees the gap.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_we_q <= 1'b0;
    end else begin
      group_we_q <= groups.we;
    end
  end

  always_ff @(posedge clk) begin
    group_sel_q <= groups.group;
    group_word_q <= groups.word;
    group_wdata_q <= groups.wdata;
  end

  // group window
  for (genvar g = 0; g < Groups; g++) begin : g_group
    always_comb begin
      mask_d[g] = mask_q[g];
      for (int unsigned k = 0; k < GroupWords; k++) begin
        for (int unsigned b = 0; b < WordWidth; b++) begin
          if (WordWidth * k + b < Qubits && group_we_q && group_sel_q == GroupWidth'(g) &&
              group_word_q == WordIndexWidth'(k)) begin
            mask_d[g][WordWidth*k+b] = group_wdata_q[b];
          end
        end
      end
    end

    // The flags of the next cycle are reduced once for each way a cycle can end, and the late
    // consume and start only pick one. That keeps the issue decision of the core out of the trees.
    assign fresh_kept[g] = &(fresh_q | written | ~mask_d[g]);
    assign fresh_consumed[g] = &(consumed | ~mask_d[g]);
    assign fresh_started[g] = &(written | ~mask_d[g]);
    assign parity_d[g] = ^(bits_d & mask_d[g]);

    assign x_parity[g] = ^(frame.x_frame & mask_q[g][DataQubits-1:0]);
    assign z_parity[g] = ^(frame.z_frame & mask_q[g][DataQubits-1:0]);
  end

  always_comb begin
    if (cond.start) begin
      all_fresh_d = fresh_started;
    end else if (cond.consume) begin
      all_fresh_d = fresh_consumed;
    end else begin
      all_fresh_d = fresh_kept;
    end
  end

  // state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= '0;
      bits_q <= '0;
      all_fresh_q <= '1;
      parity_q <= '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        mask_q[g] <= '0;
      end
    end else begin
      fresh_q <= fresh_d;
      bits_q <= bits_d;
      all_fresh_q <= all_fresh_d;
      parity_q <= parity_d;
      for (int unsigned g = 0; g < Groups; g++) begin
        mask_q[g] <= mask_d[g];
      end
    end
  end

  // condition answer
  assign qubit_ready = cond.operand < QubitWidth'(Qubits) && fresh_q[cond.operand];
  assign qubit_value = cond.operand < QubitWidth'(Qubits) && bits_q[cond.operand];

  always_comb begin
    unique case (cond.frame)
      FrameX:  frame_parity = x_parity[cond_group];
      FrameZ:  frame_parity = z_parity[cond_group];
      default: frame_parity = 1'b0;
    endcase
  end

  assign cond.ready = cond.valid && (cond.group ? all_fresh_q[cond_group] : qubit_ready);
  assign cond.value = cond.group ? parity_q[cond_group] ^ frame_parity : qubit_value;

  // group read, every word past the mask reads zero
  assign padded = PaddedWidth'(mask_q[groups.group]);
  assign groups.rdata = padded[WordWidth*groups.word+:WordWidth];

endmodule
