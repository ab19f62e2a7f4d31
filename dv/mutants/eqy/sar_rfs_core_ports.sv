// sar_rfs_core with its interfaces brought out as plain ports
module sar_rfs_core_ports
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic trig_in,

    input  logic                               ctl_start,
    input  logic                               ctl_stop,
    input  logic                               ctl_arm,
    input  logic        [ProgramAddrWidth-1:0] ctl_entry,
    input  logic        [    TimeoutWidth-1:0] ctl_timeout,
    input  logic                               ctl_clear_errors,
    output core_state_e                        ctl_state,
    output cause_e                             ctl_cause,
    output pc_t                                ctl_pc,
    output timer_t                             ctl_halt_time,

    input  logic                      program_req,
    input  logic                      program_we,
    input  logic [ProgramAddrWidth:0] program_addr,
    input  logic [              31:0] program_wdata,
    output logic [              31:0] program_rdata,

    output logic                  event_push,
    output logic  [PortWidth-1:0] event_port,
    output logic  [MaskWidth-1:0] event_mask,
    output logic  [CodeWidth-1:0] event_code,
    output time_t                 event_time,
    output logic                  event_flush,
    output time_t                 event_timer,
    input  logic  [    Ports-1:0] event_full,
    input  logic                  event_empty,

    output logic   round_push,
    output types_t round_types,
    output logic   round_final,
    output logic   round_from_data,
    output time_t  round_deadline,
    output logic   round_start,
    output logic   round_flush,
    output time_t  round_timer,
    input  types_t round_room,
    input  logic   round_idle,

    output logic       cond_valid,
    output logic       cond_group,
    output qubit_t     cond_operand,
    output frame_sel_e cond_frame,
    input  logic       cond_ready,
    input  logic       cond_value,
    output logic       cond_consume,
    output logic       cond_start,

    input  logic frame_current,
    input  logic frame_invalid,
    output logic frame_clear_core,

    output logic count_late,
    output logic count_done,
    output logic count_error
);

  logic reset_n;

  // a sequential proof starts in reset
`ifdef RESET_FIRST
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign reset_n = rst_n && started_q;
`else
  assign reset_n = rst_n;
`endif

  sar_rfs_ctl_if ctl ();
  sar_rfs_win_if #(.AddrWidth(ProgramAddrWidth + 1)) program_win ();
  sar_rfs_evq_if events ();
  sar_rfs_pend_if pending ();
  sar_rfs_cond_if cond ();
  sar_rfs_frm_if frame ();
  sar_rfs_cnt_if counters ();

  assign ctl.start = ctl_start;
  assign ctl.stop = ctl_stop;
  assign ctl.arm = ctl_arm;
  assign ctl.entry = ctl_entry;
  assign ctl.timeout = ctl_timeout;
  assign ctl.clear_errors = ctl_clear_errors;
  assign ctl_state = ctl.state;
  assign ctl_cause = ctl.cause;
  assign ctl_pc = ctl.pc;
  assign ctl_halt_time = ctl.halt_time;

  assign program_win.req = program_req;
  assign program_win.we = program_we;
  assign program_win.addr = program_addr;
  assign program_win.wdata = program_wdata;
  assign program_rdata = program_win.rdata;

  assign event_push = events.push;
  assign event_port = events.port;
  assign event_mask = events.mask;
  assign event_code = events.code;
  assign event_time = events.event_time;
  assign event_flush = events.flush;
  assign event_timer = events.timer;
  assign events.full = event_full;
  assign events.empty = event_empty;

  assign round_push = pending.push;
  assign round_types = pending.types;
  assign round_final = pending.final_round;
  assign round_from_data = pending.from_data;
  assign round_deadline = pending.deadline;
  assign round_start = pending.start;
  assign round_flush = pending.flush;
  assign round_timer = pending.timer;
  assign pending.room = round_room;
  assign pending.idle = round_idle;

  assign cond_valid = cond.valid;
  assign cond_group = cond.group;
  assign cond_operand = cond.operand;
  assign cond_frame = cond.frame;
  assign cond.ready = cond_ready;
  assign cond.value = cond_value;
  assign cond_consume = cond.consume;
  assign cond_start = cond.start;

  assign frame.current = frame_current;
  assign frame.invalid = frame_invalid;
  assign frame_clear_core = frame.clear_core;

  assign count_late = counters.late;
  assign count_done = counters.done;
  assign count_error = counters.error;

  sar_rfs_core u_core (
      .clk        (clk),
      .rst_n      (reset_n),
      .trig_in    (trig_in),
      .ctl        (ctl.core),
      .program_win(program_win.mem),
      .events     (events.core),
      .pending    (pending.core),
      .cond       (cond.core),
      .frame      (frame.core),
      .counters   (counters.core)
  );
endmodule
