module sar_bpd_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [127:0] s_axis_tdata,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [255:0] m_axis_tdata,
    input logic         m_axis_tlast,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    input logic         pready,
    input logic         pslverr,
    input logic         irq
);

  localparam int unsigned FinalFlagBit = 84;
  localparam int unsigned RoundsLsb = 188;
  localparam int unsigned FailedBit = 193;
  localparam int unsigned FinalBit = 194;
  localparam int unsigned CauseLsb = 196;
  localparam int unsigned LegLsb = 198;
  localparam int unsigned IterationLsb = 202;
  localparam logic [1:0] CauseLegs = 2'd1;
  localparam logic [1:0] CauseBudget = 2'd2;
  localparam logic [1:0] CauseSequence = 2'd3;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegIter = 12'h01C;
  localparam logic [11:0] RegIrqStatus = 12'h050;
  localparam logic [3:0] LegsReset = 4'd8;
  localparam int unsigned LegsMsb = 19;
  localparam int unsigned LegsLsb = 16;
  localparam int unsigned CtrlClearBit = 1;

  // bits of the testbench's flags
  localparam int unsigned FlagRingFull = 0;
  localparam int unsigned FlagQueueFull = 1;
  localparam int unsigned FlagStartWrite = 2;
  localparam int unsigned FlagCarry = 3;
  localparam int unsigned FlagStartBefore = 4;
  localparam int unsigned FlagStartAfter = 5;
  localparam int unsigned FlagQueueFive = 6;

  import "DPI-C" function int sar_bpd_cover_flags();

  logic beat_taken;
  logic record_taken;
  logic converged_taken;
  logic final_taken;
  logic apb_access;
  logic apb_write;
  logic [4:0] rounds;
  logic [1:0] cause;
  logic [3:0] leg;
  logic [5:0] iteration;
  logic [3:0] legs_stored;
  logic [31:0] flags;
  logic beat_taken_before;
  logic record_waiting_before;

  // Power-up values are random, so the reset points wait for one edge before they look back.
  logic primed = 1'b0;

  assign beat_taken = s_axis_tvalid && s_axis_tready;
  assign record_taken = m_axis_tvalid && m_axis_tready;
  assign rounds = m_axis_tdata[RoundsLsb+:5];
  assign cause = m_axis_tdata[CauseLsb+:2];
  assign leg = m_axis_tdata[LegLsb+:4];
  assign iteration = m_axis_tdata[IterationLsb+:6];
  assign converged_taken = record_taken && !m_axis_tdata[FailedBit];
  assign final_taken = record_taken && m_axis_tdata[FinalBit];
  assign apb_access = psel && penable && pready;
  assign apb_write = apb_access && pwrite && !pslverr;

  // LEGS as software last wrote it, for the last-leg point
  // verilator coverage_off
  always_ff @(posedge clk) begin
    primed <= 1'b1;
    flags <= sar_bpd_cover_flags();
    beat_taken_before <= rst_n && beat_taken;
    record_waiting_before <= primed && rst_n && m_axis_tvalid;
    if (!rst_n) begin
      legs_stored <= LegsReset;
    end else if (apb_write && paddr[11:2] == RegIter[11:2] && pstrb[2]) begin
      legs_stored <= pwdata[LegsMsb:LegsLsb] == '0 ? 4'd1 : pwdata[LegsMsb:LegsLsb];
    end
  end
  // verilator coverage_on

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // converging leg and iteration
  cp_leg_first :
  cover property (converged_taken && leg == 4'd0);
  cp_leg_second :
  cover property (converged_taken && leg == 4'd1);
  cp_leg_last :
  cover property (converged_taken && legs_stored > 4'd2 && leg == legs_stored - 4'd1);
  cp_iteration_first :
  cover property (converged_taken && leg == 4'd0 && iteration == 6'd0);
  cp_iteration_later :
  cover property (converged_taken && iteration != 6'd0);
  cp_iteration_leg_start :
  cover property (converged_taken && leg != 4'd0 && iteration == 6'd0);

  // final windows of every length
  cp_final_rounds_1 :
  cover property (final_taken && rounds == 5'd1);
  cp_final_rounds_2 :
  cover property (final_taken && rounds == 5'd2);
  cp_final_rounds_3 :
  cover property (final_taken && rounds == 5'd3);
  cp_final_rounds_4 :
  cover property (final_taken && rounds == 5'd4);
  cp_final_rounds_5 :
  cover property (final_taken && rounds == 5'd5);
  cp_final_rounds_6 :
  cover property (final_taken && rounds == 5'd6);
  cp_final_rounds_7 :
  cover property (final_taken && rounds == 5'd7);
  cp_final_rounds_8 :
  cover property (final_taken && rounds == 5'd8);
  cp_final_rounds_9 :
  cover property (final_taken && rounds == 5'd9);
  cp_final_rounds_10 :
  cover property (final_taken && rounds == 5'd10);
  cp_final_rounds_11 :
  cover property (final_taken && rounds == 5'd11);
  cp_final_rounds_12 :
  cover property (final_taken && rounds == 5'd12);
  cp_final_rounds_13 :
  cover property (final_taken && rounds == 5'd13);
  cp_final_rounds_14 :
  cover property (final_taken && rounds == 5'd14);
  cp_final_rounds_15 :
  cover property (final_taken && rounds == 5'd15);
  cp_final_rounds_16 :
  cover property (final_taken && rounds == 5'd16);
  cp_final_rounds_17 :
  cover property (final_taken && rounds == 5'd17);
  cp_final_rounds_18 :
  cover property (final_taken && rounds == 5'd18);
  cp_final_rounds_19 :
  cover property (final_taken && rounds == 5'd19);
  cp_final_rounds_20 :
  cover property (final_taken && rounds == 5'd20);
  cp_final_rounds_21 :
  cover property (final_taken && rounds == 5'd21);
  cp_final_rounds_22 :
  cover property (final_taken && rounds == 5'd22);
  cp_final_rounds_23 :
  cover property (final_taken && rounds == 5'd23);
  cp_final_rounds_24 :
  cover property (final_taken && rounds == 5'd24);

  // failures
  cp_cause_legs :
  cover property (record_taken && m_axis_tdata[FailedBit] && cause == CauseLegs);
  cp_cause_budget :
  cover property (record_taken && m_axis_tdata[FailedBit] && cause == CauseBudget);
  cp_cause_sequence :
  cover property (record_taken && m_axis_tdata[FailedBit] && cause == CauseSequence);
  cp_final_failed :
  cover property (final_taken && m_axis_tdata[FailedBit]);

  // carry and the stream side
  cp_carry_nonzero :
  cover property (flags[FlagCarry]);
  cp_beat_back_to_back :
  cover property (beat_taken && beat_taken_before);
  cp_beat_final_flag :
  cover property (beat_taken && s_axis_tdata[FinalFlagBit]);
  cp_beat_wait :
  cover property (s_axis_tvalid && !s_axis_tready);
  cp_record_wait :
  cover property (m_axis_tvalid && !m_axis_tready);
  cp_ring_full :
  cover property (flags[FlagRingFull]);
  cp_queue_full :
  cover property (flags[FlagQueueFull]);
  cp_queue_five :
  cover property (flags[FlagQueueFive]);
  cp_record_last :
  cover property (record_taken && m_axis_tlast);

  // writes around a window start
  cp_write_in_start :
  cover property (flags[FlagStartWrite]);
  cp_write_before_start :
  cover property (flags[FlagStartBefore]);
  cp_write_after_start :
  cover property (flags[FlagStartAfter]);

  // registers
  cp_apb_error :
  cover property (apb_access && pslverr);
  cp_counter_clear :
  cover property (apb_write && paddr[11:2] == RegCtrl[11:2] && pstrb[0] && pwdata[CtrlClearBit]);
  cp_irq_clear :
  cover property (apb_write && paddr[11:2] == RegIrqStatus[11:2] && pstrb[0] && pwdata[3:0] != '0);
  cp_irq_rise :
  cover property (irq && !$past(irq));

  // reset, sampled whatever rst_n is
  cp_reset_record_waiting :
  cover property (disable iff (1'b0) !rst_n && record_waiting_before);
  cp_beat_after_reset :
  cover property (disable iff (1'b0) rst_n && beat_taken && $past(!rst_n));
  cp_apb_after_reset :
  cover property (disable iff (1'b0) rst_n && psel && penable && $past(!rst_n));

endmodule
