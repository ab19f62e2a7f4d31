module sar_rfs_core_cursor_formal
  import sar_rfs_pkg::*;
  import sar_rfs_core_pkg::*;
#(
    localparam int unsigned ExactWidth = DistanceHighWidth + TimeWidth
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

  typedef logic signed [ExactWidth-1:0] exact_t;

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

  // program words are free, as in the core harness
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

  // Cursor and timer are kept exact in 49 bits, so they do not wrap where the 48-bit timer does.
  // The delay of the issued instruction is decoded from its word.
  logic   stopped;
  logic   issue;
  logic   adjusted;
  logic   wide_delay;
  exact_t delay;
  exact_t cursor_q;
  exact_t timer_q;

  assign stopped = ctl.state == StateStopped;
  assign issue = u_dut.issue;
  assign adjusted = issue && u_dut.timed && u_dut.adjust;
  assign wide_delay = u_dut.head.word[OpcodeLsb+:4] == OpWait;
  assign delay = wide_delay ? exact_t'(u_dut.head.word[WaitDelayWidth-1:0]) :
      exact_t'(u_dut.head.word[DelayWidth-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.start) begin
      cursor_q <= '0;
      timer_q  <= '0;
    end else if (!stopped) begin
      timer_q <= timer_q + 1'b1;
      if (adjusted) begin
        cursor_q <= timer_q + exact_t'(Lead);
      end else if (issue) begin
        cursor_q <= cursor_q + delay;
      end
    end
  end

  // the split registers read as one number
  exact_t distance;
  exact_t split;
  logic signed [1:0] carry;

  assign distance = cursor_q - timer_q;
  assign carry = u_dut.distance_carry_q;
  assign split = {u_dut.upper_q, u_dut.lower_q, u_dut.distance_low_q} +
      (exact_t'(carry) <<< TimeWidth);

  // The time of the head against the timer, from its 16-bit delay. The short compares are exact
  // unless the distance lies within 2^16 of its wrap at 2^48.
  logic   wrap_edge;
  exact_t ahead;
  logic   early;
  logic   beyond;

  assign wrap_edge = distance[ExactWidth-1:TimeWidth] == {1'b0, {(DistanceHighWidth - 1) {1'b1}}} ||
      distance[ExactWidth-1:TimeWidth] == {1'b1, {(DistanceHighWidth - 1) {1'b0}}};
  assign ahead = distance + exact_t'(u_dut.head.word[DelayWidth-1:0]);
  assign early = ahead < exact_t'(Lead);
  assign beyond = ahead > exact_t'(Horizon);

  always_comb begin
    if (rst_n) begin
      f_distance : assert (split == distance);
      f_cursor_low : assert (u_dut.cursor_q == cursor_q[TimeWidth-1:0]);
      f_timer_low : assert (u_dut.timer_q == timer_q[TimerWidth-1:0]);
      f_compare_exact :
      assert (!u_dut.head_valid || wrap_edge || (u_dut.early == early && u_dut.beyond == beyond));
    end
  end

  // invariants
  logic [QueueDepth-1:0] undecoded;

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      undecoded[i] = i < 32'(u_dut.u_fetch.count_q) && u_dut.u_fetch.entry_q[i] !=
          predecode(u_dut.u_fetch.entry_q[i].word, u_dut.u_fetch.entry_q[i].past_end);
    end
  end

  always_comb begin
    if (rst_n) begin
      f_decoded : assert (undecoded == '0);
      f_carry : assert (carry != -2'sd2);
      f_neighbours :
      assert (u_dut.upper_plus_q == u_dut.upper_q + 1'b1 &&
                             u_dut.upper_minus_q == u_dut.upper_q - 1'b1);
    end
  end

  // carries across the split
  logic moving;

  assign moving = !stopped && !adjusted;

  always_comb begin
    if (rst_n) begin
      c_carry_up : cover (moving && carry == 2'sd1);
      c_carry_down : cover (moving && carry == -2'sd1);
      c_upper_up : cover (moving && u_dut.upper_up);
      c_upper_down : cover (moving && u_dut.upper_down);
      c_wide_delay : cover (moving && issue && wide_delay && u_dut.upper_up);
      c_near_carry : cover (u_dut.head_valid && u_dut.near && carry != '0);
    end
  end
endmodule
