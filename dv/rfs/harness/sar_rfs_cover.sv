module sar_rfs_cover
  import sar_rfs_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_iq_tvalid,
    input logic                    s_iq_tready,
    input logic [     IqWidth-1:0] s_iq_tdata,
    input logic                    m_syn_x_tvalid,
    input logic                    m_syn_x_tready,
    input logic [    SynWidth-1:0] m_syn_x_tdata,
    input logic                    m_syn_z_tvalid,
    input logic                    m_syn_z_tready,
    input logic [    SynWidth-1:0] m_syn_z_tdata,
    input logic                    s_rec_x_tvalid,
    input logic                    s_rec_x_tready,
    input logic [ RecordWidth-1:0] s_rec_x_tdata,
    input logic                    s_rec_z_tvalid,
    input logic                    s_rec_z_tready,
    input logic [ RecordWidth-1:0] s_rec_z_tdata,
    input logic [       Ports-1:0] ev_valid,
    input logic                    trig_in,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic                    pready,
    input logic                    pslverr,
    sar_rfs_res_if                 result,
    sar_rfs_evq_if                 events,
    sar_rfs_pend_if                pending,
    sar_rfs_cond_if                cond,
    sar_rfs_frm_if                 frame,
    sar_rfs_sent_if                sent,
    sar_rfs_ctl_if                 ctl,
    sar_rfs_tab_if                 table_win,
    sar_rfs_cnt_if                 counters
);

  localparam int unsigned HeldCycles = 16;
  localparam int unsigned IqQubitWidth = 16;
  localparam logic [ApbAddrWidth-1:0] GroupEnd = RegGroup + Groups * GroupStride;

  logic iq_taken;
  logic record_x_taken;
  logic record_z_taken;
  logic record_taken;
  logic failed_taken;
  logic final_taken;
  logic x_waiting;
  logic z_waiting;
  logic apb_access;
  logic apb_wait;
  logic ctrl_write;
  logic start_written;
  logic counter_clear_written;
  logic drop_written;
  logic frame_clear;
  logic started;
  logic leaving_run;
  logic program_window;
  logic table_window;
  logic group_window;

  // Power-up values are random under --x-initial unique, so the reset points wait for one edge
  // before they look at the cycle before a reset.
  logic primed = 1'b0;

  core_state_e state_before;
  logic [Ports-1:0] ports_seen;
  logic [4:0] x_held;
  logic [4:0] z_held;

  assign iq_taken = s_iq_tvalid && s_iq_tready;
  assign record_x_taken = s_rec_x_tvalid && s_rec_x_tready;
  assign record_z_taken = s_rec_z_tvalid && s_rec_z_tready;
  assign record_taken = record_x_taken || record_z_taken;
  assign failed_taken = (record_x_taken && s_rec_x_tdata[RecordFailedBit])
      || (record_z_taken && s_rec_z_tdata[RecordFailedBit]);
  assign final_taken = (m_syn_x_tvalid && m_syn_x_tready && m_syn_x_tdata[SynFinalBit])
      || (m_syn_z_tvalid && m_syn_z_tready && m_syn_z_tdata[SynFinalBit]);
  assign x_waiting = m_syn_x_tvalid && !m_syn_x_tready;
  assign z_waiting = m_syn_z_tvalid && !m_syn_z_tready;

  assign apb_access = psel && penable && pready;
  assign apb_wait = psel && penable && !pready;
  assign ctrl_write = apb_access && pwrite && paddr[ApbAddrWidth-1:2] == RegCtrl[ApbAddrWidth-1:2];
  assign start_written = ctrl_write && !pslverr && pstrb[0] && pwdata[CtrlStart];
  assign counter_clear_written = ctrl_write && !pslverr && pstrb[0] && pwdata[CtrlCounterClear];
  assign drop_written = apb_access && pwrite && !pslverr && pstrb[0] && pwdata[IrqDrop]
      && paddr[ApbAddrWidth-1:2] == RegIrqStatus[ApbAddrWidth-1:2];
  assign program_window = paddr >= RegProgram;
  assign table_window = paddr >= RegTable && paddr < RegProgram;
  assign group_window = paddr >= RegGroup && paddr < GroupEnd;

  assign frame_clear = frame.clear_core || frame.clear_apb;
  assign started = state_before == StateStopped && ctl.state == StateRunning;
  assign leaving_run = state_before == StateRunning && ctl.state != StateRunning;

  // copies of the cycle before and run lengths, kept out of the line coverage
  // verilator coverage_off
  always_ff @(posedge clk) begin
    primed <= 1'b1;
    state_before <= ctl.state;
    if (!rst_n) begin
      ports_seen <= '0;
      x_held <= '0;
      z_held <= '0;
    end else begin
      ports_seen <= ports_seen | ev_valid;
      x_held <= !x_waiting ? '0 : x_held + 5'(x_held < HeldCycles);
      z_held <= !z_waiting ? '0 : z_held + 5'(z_held < HeldCycles);
    end
  end
  // verilator coverage_on

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // halt causes, from RUNNING
  cp_halt_halt :
  cover property (leaving_run && ctl.cause == CauseHalt);
  cp_halt_late :
  cover property (leaving_run && ctl.cause == CauseLate);
  cp_halt_timeout :
  cover property (leaving_run && ctl.cause == CauseTimeout);
  cp_halt_frame :
  cover property (leaving_run && ctl.cause == CauseFrame);
  cp_halt_illegal :
  cover property (leaving_run && ctl.cause == CauseIllegal);
  cp_halt_address :
  cover property (leaving_run && ctl.cause == CauseAddress);
  cp_halt_stop :
  cover property (leaving_run && ctl.cause == CauseStop);

  // drain and stop
  cp_drain_long :
  cover property (state_before == StateDraining && ctl.state == StateDraining);
  cp_stop_draining :
  cover property (state_before == StateDraining && ctl.state == StateStopped
                  && ctl.cause == CauseStop);

  // starts
  cp_start_apb :
  cover property (started && $past(start_written));
  cp_start_trig :
  cover property (started && !$past(start_written));
  cp_start_apb_and_trig :
  cover property (started && $past(start_written) && $past(trig_in, 2) && $past(ctl.arm));
  cp_start_refused :
  cover property (ctrl_write && pslverr && pstrb[0] && pwdata[CtrlStart]
                  && ctl.state != StateStopped);
  cp_trig_ignored :
  cover property (trig_in && ctl.arm && ctl.state != StateStopped);

  // event ports
  cp_event_every_port :
  cover property ((ports_seen | ev_valid) == '1 && ports_seen != '1);
  cp_event_all_ports_at_once :
  cover property (ev_valid == '1);
  cp_port_full :
  cover property (events.full != '0);
  cp_flush_events_held :
  cover property (events.flush && !events.empty);

  // conditions
  cp_result_at_consume :
  cover property (cond.consume && !cond.group && result.valid && result.qubit == cond.operand);
  cp_group_frame_x :
  cover property (cond.consume && cond.group && cond.frame == FrameX);
  cp_group_frame_z :
  cover property (cond.consume && cond.group && cond.frame == FrameZ);

  // readout
  cp_iq_back_to_back :
  cover property (iq_taken && $past(iq_taken));
  cp_iq_drop_disabled :
  cover property (iq_taken && !table_win.readout_en);
  cp_iq_drop_number :
  cover property (iq_taken && table_win.readout_en && s_iq_tdata[IqQubitWidth-1:0] >= Qubits);
  cp_duplicate :
  cover property (counters.duplicate);

  // rounds
  cp_pending_full :
  cover property (pending.room != '1);
  cp_round_complete :
  cover property (sent.counted != '0 && counters.missing == '0);
  cp_round_missing :
  cover property (counters.missing != '0);
  cp_round_from_data :
  cover property (pending.push && pending.from_data);
  cp_round_final :
  cover property (final_taken);
  cp_overrun :
  cover property (sent.overrun != '0);
  cp_round_held_long :
  cover property (x_held >= HeldCycles || z_held >= HeldCycles);
  cp_round_queues_busy :
  cover property (x_waiting && z_waiting);

  // records and frame
  cp_record_failed :
  cover property (failed_taken);
  cp_frame_clear_core :
  cover property (frame.clear_core);
  cp_frame_clear_apb :
  cover property (frame.clear_apb);
  cp_record_at_clear :
  cover property (record_taken && frame_clear);
  cp_overrun_at_clear :
  cover property (sent.overrun != '0 && frame_clear);
  cp_frame_current_rise :
  cover property (frame.current && !$past(frame.current));

  // counters and status
  cp_counter_clear :
  cover property (counter_clear_written);
  cp_counter_clear_after_event :
  cover property (counter_clear_written && $past(ev_valid != '0));
  cp_drop_set_and_cleared :
  cover property (drop_written && $past(iq_taken && !table_win.readout_en));

  // APB
  cp_window_read_wait :
  cover property (apb_access && !pwrite && $past(apb_wait));
  cp_program_window_error :
  cover property (apb_access && pslverr && program_window);
  cp_table_window_error :
  cover property (apb_access && pslverr && table_window);
  cp_group_window_error :
  cover property (apb_access && pslverr && group_window);

  // reset, sampled whatever rst_n is
  cp_reset_running :
  cover property (disable iff (1'b0) primed && !rst_n && $past(rst_n)
                  && state_before == StateRunning);
  cp_iq_after_reset :
  cover property (disable iff (1'b0) iq_taken && $past(!rst_n));
  cp_record_after_reset :
  cover property (disable iff (1'b0) record_taken && $past(!rst_n));
  cp_apb_after_reset :
  cover property (disable iff (1'b0) rst_n && psel && !penable && $past(!rst_n));

endmodule
