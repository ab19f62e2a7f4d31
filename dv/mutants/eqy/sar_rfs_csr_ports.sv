// sar_rfs_csr with its interfaces brought out as plain ports
module sar_rfs_csr_ports
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    output logic [            31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq,

    output logic                               ctl_start,
    output logic                               ctl_stop,
    output logic                               ctl_arm,
    output logic        [ProgramAddrWidth-1:0] ctl_entry,
    output logic        [    TimeoutWidth-1:0] ctl_timeout,
    output logic                               ctl_clear_errors,
    input  core_state_e                        ctl_state,
    input  cause_e                             ctl_cause,
    input  pc_t                                ctl_pc,
    input  timer_t                             ctl_halt_time,

    output logic                      program_req,
    output logic                      program_we,
    output logic [ProgramAddrWidth:0] program_addr,
    output logic [              31:0] program_wdata,
    input  logic [              31:0] program_rdata,

    output logic                table_readout_en,
    output logic                table_req,
    output logic                table_we,
    output logic [QubitWidth:0] table_addr,
    output logic [        31:0] table_wdata,
    input  logic [        31:0] table_rdata,

    output logic                  group_we,
    output logic [GroupWidth-1:0] group_group,
    output logic [           3:0] group_word,
    output logic [          31:0] group_wdata,
    input  logic [          31:0] group_rdata,

    input  data_bits_t                       frame_x_frame,
    input  data_bits_t                       frame_z_frame,
    input  logic                             frame_current,
    input  logic                             frame_invalid,
    input  logic       [RoundCountWidth-1:0] frame_sent_x,
    input  logic       [RoundCountWidth-1:0] frame_covered_x,
    input  logic       [RoundCountWidth-1:0] frame_sent_z,
    input  logic       [RoundCountWidth-1:0] frame_covered_z,
    output logic                             frame_clear_apb,

    input logic   [EventCountWidth-1:0] count_events,
    input logic                         count_late,
    input logic                         count_done,
    input logic                         count_error,
    input logic                         count_iq,
    input logic                         count_iq_drop,
    input logic                         count_duplicate,
    input logic   [   MissingWidth-1:0] count_missing,
    input types_t                       count_rounds,
    input types_t                       count_overrun,
    input types_t                       count_records,
    input types_t                       count_failed,
    input logic                         count_invalid_set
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
  sar_rfs_tab_if table_win ();
  sar_rfs_grp_if groups ();
  sar_rfs_frm_if frame ();
  sar_rfs_cnt_if counters ();

  assign ctl_start = ctl.start;
  assign ctl_stop = ctl.stop;
  assign ctl_arm = ctl.arm;
  assign ctl_entry = ctl.entry;
  assign ctl_timeout = ctl.timeout;
  assign ctl_clear_errors = ctl.clear_errors;
  assign ctl.state = ctl_state;
  assign ctl.cause = ctl_cause;
  assign ctl.pc = ctl_pc;
  assign ctl.halt_time = ctl_halt_time;

  assign program_req = program_win.req;
  assign program_we = program_win.we;
  assign program_addr = program_win.addr;
  assign program_wdata = program_win.wdata;
  assign program_win.rdata = program_rdata;

  assign table_readout_en = table_win.readout_en;
  assign table_req = table_win.req;
  assign table_we = table_win.we;
  assign table_addr = table_win.addr;
  assign table_wdata = table_win.wdata;
  assign table_win.rdata = table_rdata;

  assign group_we = groups.we;
  assign group_group = groups.group;
  assign group_word = groups.word;
  assign group_wdata = groups.wdata;
  assign groups.rdata = group_rdata;

  assign frame.x_frame = frame_x_frame;
  assign frame.z_frame = frame_z_frame;
  assign frame.current = frame_current;
  assign frame.invalid = frame_invalid;
  assign frame.sent_x = frame_sent_x;
  assign frame.covered_x = frame_covered_x;
  assign frame.sent_z = frame_sent_z;
  assign frame.covered_z = frame_covered_z;
  assign frame_clear_apb = frame.clear_apb;

  assign counters.events = count_events;
  assign counters.late = count_late;
  assign counters.done = count_done;
  assign counters.error = count_error;
  assign counters.iq = count_iq;
  assign counters.iq_drop = count_iq_drop;
  assign counters.duplicate = count_duplicate;
  assign counters.missing = count_missing;
  assign counters.rounds = count_rounds;
  assign counters.overrun = count_overrun;
  assign counters.records = count_records;
  assign counters.failed = count_failed;
  assign counters.invalid_set = count_invalid_set;

  sar_rfs_csr u_csr (
      .clk        (clk),
      .rst_n      (reset_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .ctl        (ctl.csr),
      .program_win(program_win.csr),
      .table_win  (table_win.csr),
      .groups     (groups.csr),
      .frame      (frame.csr),
      .counters   (counters.csr)
  );
endmodule
