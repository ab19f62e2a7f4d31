module sar_rfs_core_formal
  import sar_rfs_pkg::*;
  import sar_rfs_core_pkg::*;
#(
    localparam int unsigned WaitedWidth = TimeoutWidth
) (
    input logic clk,

    // free choices of the registers, the other units and trig_in
    input logic pick_start,
    input logic pick_stop,
    input logic pick_arm,
    input logic [ProgramAddrWidth-1:0] pick_entry,
    input logic [TimeoutWidth-1:0] pick_timeout,
    input logic pick_clear_errors,
    input logic pick_trig,
    input logic pick_window_req,
    input logic pick_window_we,
    input logic [7:0] pick_window_addr,
    input logic [31:0] pick_window_wdata,
    input logic [Ports-1:0] pick_full,
    input logic pick_empty,
    input types_t pick_room,
    input logic pick_idle,
    input logic pick_ready,
    input logic pick_value,
    input logic pick_current,
    input logic pick_invalid
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  sar_rfs_ctl_if ctl ();
  sar_rfs_win_if #(.AddrWidth(8)) program_win ();
  sar_rfs_evq_if events ();
  sar_rfs_pend_if pending ();
  sar_rfs_cond_if cond ();
  sar_rfs_frm_if frame ();
  sar_rfs_cnt_if counters ();

  sar_rfs_core u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .trig_in    (pick_trig),
      .ctl        (ctl.core),
      .program_win(program_win.mem),
      .events     (events.core),
      .pending    (pending.core),
      .cond       (cond.core),
      .frame      (frame.core),
      .counters   (counters.core)
  );

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // The program words come from the RAM, whose read data the script cuts free, so every
  // instruction stream is checked. The window opens only while the core is STOPPED.
  assign ctl.start = pick_start;
  assign ctl.stop = pick_stop;
  assign ctl.arm = pick_arm;
  assign ctl.entry = pick_entry;
  assign ctl.timeout = pick_timeout;
  assign ctl.clear_errors = pick_clear_errors;

  assign program_win.req = pick_window_req && ctl.state == StateStopped;
  assign program_win.we = pick_window_we;
  assign program_win.addr = pick_window_addr;
  assign program_win.wdata = pick_window_wdata;

  assign events.full = pick_full;
  assign events.empty = pick_empty;
  assign pending.room = pick_room;
  assign pending.idle = pick_idle;
  assign cond.ready = pick_ready;
  assign cond.value = pick_value;
  assign frame.current = pick_current;
  assign frame.invalid = pick_invalid;

  // cycles of the current wait before this one
  logic waiting;
  logic issue;
  logic halt;
  logic [WaitedWidth-1:0] waited_q;

  assign waiting = u_dut.active && u_dut.waits && !u_dut.head.illegal && !u_dut.head.past_end;
  assign issue = u_dut.issue;
  assign halt = u_dut.halt_error || u_dut.halt_program || u_dut.stop;

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting || issue || halt) begin
      waited_q <= '0;
    end else if (!(&waited_q)) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // The head is due in its earliest issue cycle E: the cycle after an issue, the third after a
  // taken jump, and the second after a start, or the third when the start meets a window access.
  logic [1:0] due_in_q;
  logic bubble;

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      due_in_q <= '0;
    end else if (u_dut.start) begin
      due_in_q <= program_win.req ? 2'd3 : 2'd2;
    end else if (u_dut.redirect) begin
      due_in_q <= 2'd3;
    end else if (issue) begin
      due_in_q <= 2'd1;
    end else if (due_in_q != '0) begin
      due_in_q <= due_in_q - 1'b1;
    end
  end

  assign bubble = due_in_q == 2'd1 && ctl.state == StateRunning && !u_dut.stop &&
      !u_dut.head_valid;

  // effects of one cycle
  logic [3:0] effects;
  logic timeout_halt;
  logic stopped;

  assign effects = {events.push, pending.push, cond.consume, frame.clear_core};
  assign timeout_halt = u_dut.halt_error && u_dut.halt_cause == CauseTimeout;
  assign stopped = ctl.state == StateStopped;

  always_comb begin
    if (rst_n) begin
      f_wait_bound : assert (!(waiting && ctl.timeout != '0 &&
                               waited_q >= WaitedWidth'(ctl.timeout)) || timeout_halt || u_dut.stop);
      f_timeout_due : assert (!timeout_halt || (ctl.timeout != '0 &&
                                                waited_q >= WaitedWidth'(ctl.timeout)));
      f_one_effect : assert ((effects & (effects - 1'b1)) == '0);
      f_effect_issued : assert (effects == '0 || issue);
      f_issue_running : assert (!issue || (ctl.state == StateRunning && !u_dut.stop));
      f_stopped_quiet : assert (!stopped || (effects == '0 && !issue && !u_dut.halt_error &&
                                             !u_dut.halt_program));
      f_head_at_earliest : assert (!bubble);
      f_wait_count : assert (!waiting || waited_q == WaitedWidth'(u_dut.wait_count_q));
    end
  end

  always_comb begin
    if (rst_n) begin
      c_timeout : cover (timeout_halt && ctl.timeout == TimeoutWidth'(3));
      c_wait_ends : cover (waiting && issue && waited_q == WaitedWidth'(2));
    end
  end
endmodule
