module sar_cover
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [RecordWidth-1:0] m_axis_tdata,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    sar_ctrl_if.monitor ctrl,
    sar_win_if.monitor win,
    sar_csr_if csr,
    sar_carry_if.monitor carry
);

  localparam logic [LatencyWidth-1:0] LatencyTarget = 2300;

  record_t record;
  logic beat_taken;
  logic record_taken;
  logic record_waiting;
  logic failed_taken;
  logic final_taken;
  logic first_window;
  logic apb_access;
  logic apb_write;
  logic [ApbAddrWidth-3:0] word;
  phase_e phase_before;
  logic phase_entered;
  logic [3:0] stamps;

  assign record = record_t'(m_axis_tdata);
  assign beat_taken = s_axis_tvalid && s_axis_tready;
  assign record_taken = m_axis_tvalid && m_axis_tready;
  assign record_waiting = m_axis_tvalid && !m_axis_tready;
  assign failed_taken = record_taken && record.failed;
  assign final_taken = record_taken && record.final_window && !record.failed;
  assign first_window = record.first_round == '0;
  assign apb_access = psel && penable && pready;
  assign apb_write = apb_access && pwrite && !pslverr && pstrb != '0;
  assign word = paddr[ApbAddrWidth-1:2];
  assign phase_entered = ctrl.phase != phase_before;

  // The timestamp queue is held inside sar_seq. Its depth is followed here from the pushes
  // (win.last_round_seen) and the pops (csr.lat_valid) that the interfaces show. These registers
  // are kept out of the line coverage, which measures the design.
  // verilator coverage_off
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_before <= PHASE_IDLE;
      stamps <= '0;
    end else begin
      phase_before <= ctrl.phase;
      stamps <= stamps + 4'(win.last_round_seen) - 4'(csr.lat_valid);
    end
  end
  // verilator coverage_on

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // phases entered
  cp_phase_seed :
  cover property (phase_entered && ctrl.phase == PHASE_SEED);
  cp_phase_grow :
  cover property (phase_entered && ctrl.phase == PHASE_GROW);
  cp_phase_peel :
  cover property (phase_entered && ctrl.phase == PHASE_PEEL);
  cp_phase_commit :
  cover property (phase_entered && ctrl.phase == PHASE_COMMIT);
  cp_phase_wait :
  cover property (phase_entered && ctrl.phase == PHASE_WAIT);
  cp_phase_clear :
  cover property (phase_entered && ctrl.phase == PHASE_CLEAR);

  // aborts
  cp_abort_seed :
  cover property (ctrl.abort && ctrl.phase == PHASE_SEED);
  cp_abort_grow :
  cover property (ctrl.abort && ctrl.phase == PHASE_GROW);
  cp_abort_peel :
  cover property (ctrl.abort && ctrl.phase == PHASE_PEEL);

  // Cause defect store has no point. A window of more than 512 defects fills the edge store
  // first, so its record reports cause edge store.
  cp_fail_budget :
  cover property (failed_taken && record.cause == CAUSE_BUDGET);
  cp_fail_edge :
  cover property (failed_taken && record.cause == CAUSE_EDGE);
  cp_fail_peel :
  cover property (failed_taken && record.cause == CAUSE_PEEL);
  cp_fail_sequence :
  cover property (failed_taken && record.cause == CAUSE_SEQUENCE);

  // final windows
  cp_final_first_1 :
  cover property (final_taken && first_window && record.rounds == 5'd1);
  cp_final_first_26 :
  cover property (final_taken && first_window && record.rounds == 5'd26);
  cp_final_later_14 :
  cover property (final_taken && !first_window && record.rounds == 5'd14);
  cp_final_later_26 :
  cover property (final_taken && !first_window && record.rounds == 5'd26);

  // closing windows
  cp_closing_opened :
  cover property (ctrl.open && win.open_closing);
  cp_closing_converted :
  cover property (win.seq_close);

  // streams
  cp_carry_sent :
  cover property (carry.valid && carry.mask != '0);
  cp_beat_held :
  cover property (s_axis_tvalid && !s_axis_tready);
  cp_master_stalled_full :
  cover property (record_waiting && ctrl.queue_count == 2'd2);
  cp_beats_back_to_back :
  cover property (beat_taken && $past(beat_taken));

  // registers
  cp_apb_error :
  cover property (apb_access && pslverr);
  cp_write_weights :
  cover property (apb_write && word == RegWeights[ApbAddrWidth-1:2]);
  cp_write_budget :
  cover property (apb_write && word == RegBudget[ApbAddrWidth-1:2]);
  cp_apply_weights :
  cover property (ctrl.open && csr.apply && csr.weights_pending);

  // timestamps and latency
  cp_stamps_full :
  cover property (stamps == 4'(StampDepth));
  cp_latency_over_target :
  cover property (csr.lat_valid && csr.lat_value > LatencyTarget);

  // reset, sampled whatever rst_n is
  cp_reset_record_waiting :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n && record_waiting));
  cp_beat_after_reset :
  cover property (disable iff (1'b0) beat_taken && $past(!rst_n));

endmodule
