module sar_rfs_core
  import sar_rfs_pkg::*;
  import sar_rfs_core_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic trig_in,

    sar_rfs_ctl_if.core  ctl,
    sar_rfs_win_if.mem   program_win,
    sar_rfs_evq_if.core  events,
    sar_rfs_pend_if.core pending,
    sar_rfs_cond_if.core cond,
    sar_rfs_frm_if.core  frame,
    sar_rfs_cnt_if.core  counters
);

  localparam int unsigned WaitCountWidth = TimeoutWidth;
  localparam int unsigned HighDelayWidth = WaitDelayWidth - TimeWidth;

  typedef logic signed [DistanceHighWidth-1:0] distance_high_t;

  // state and status
  core_state_e state_q;
  cause_e cause_q;
  timer_t halt_time_q;
  timer_t timer_q;
  pc_t pc_q;
  logic trig_q;
  logic stop_q;
  logic done_q;

  // program state
  logic asap_q;
  time_t cursor_q;
  logic [Ports-1:0] port_at_cursor_q;
  logic [RegisterWidth-1:0] register_q[Registers];
  logic [Registers-1:0] register_zero_q;
  logic [Registers-1:0] register_one_q;
  logic [WaitCountWidth-1:0] wait_count_q;

  // cursor minus timer as high part, low part and a carry still to be added to the high part
  time_t distance_low_q;
  distance_high_t distance_high;
  logic signed [1:0] distance_carry_q;

  // head of the instruction queue
  logic head_valid;
  instr_t head;
  logic [PortWidth-1:0] head_port;
  types_t head_types;
  cond_e head_condition;
  logic [RegisterIndexWidth-1:0] head_register;
  qubit_t head_operand;
  logic [RegisterWidth-1:0] head_value;
  logic [ProgramAddrWidth-1:0] head_target;
  time_t head_delay;
  logic [HighDelayWidth-1:0] head_delay_high;

  // run control
  logic stopped;
  logic running;
  logic start;
  logic stop;
  logic active;

  // time of the head
  logic high_zero;
  logic high_minus_one;
  logic high_one;
  logic high_minus_two;
  logic carry_up;
  logic carry_down;
  logic carry_none;
  logic near_zero;
  logic near_minus;
  logic near;
  logic negative;
  bound_t distance;
  logic early;
  logic beyond;
  logic adjust;
  time_t head_time;
  logic moved;

  // issue
  logic timed;
  logic timed_stall;
  logic timed_late;
  logic waits;
  logic wait_ready;
  logic timeout_hit;
  logic frame_halt;
  logic condition_value;
  logic branch_taken;
  logic loop_taken;
  logic issue;
  logic redirect;
  logic halt_error;
  logic halt_program;
  logic halt_late;
  cause_e halt_cause;
  logic drained;
  logic drain_end;

  logic [TimeWidth+1:0] low_sum;
  typedef logic signed [HighDelayWidth+1:0] lower_t;
  typedef logic signed [DistanceHighWidth-HighDelayWidth-1:0] upper_t;

  logic [HighDelayWidth-1:0] lower_q;
  upper_t upper_q;
  upper_t upper_plus_q;
  upper_t upper_minus_q;
  lower_t lower_carried;
  lower_t lower_with_wait;
  lower_t lower_next;
  logic signed [1:0] upper_carry;
  logic upper_up;
  logic upper_down;
  logic [RegisterWidth-1:0] register_next;

  assign stopped = state_q == StateStopped;
  assign running = state_q == StateRunning;

  // A stop acts in the cycle after its write, so that the APB inputs do not reach the issue
  // decision and the queue flush in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trig_q <= 1'b0;
      stop_q <= 1'b0;
    end else begin
      trig_q <= trig_in;
      stop_q <= ctl.stop;
    end
  end

  assign start  = stopped && (ctl.start || (trig_q && ctl.arm));
  assign stop   = stop_q && !stopped;
  assign active = running && head_valid && !stop;

  sar_rfs_core_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .program_win(program_win),
      .stopped    (stopped),
      .running    (running),
      .start      (start),
      .entry      (ctl.entry),
      .pop        (issue),
      .redirect   (redirect),
      .target     (head_target),
      .cancel     (halt_error || halt_program || stop),
      .head_valid (head_valid),
      .head       (head)
  );

  // head fields
  assign head_port = head.word[PortLsb+:PortWidth];
  assign head_types[TypeX] = head.word[RoundXBit];
  assign head_types[TypeZ] = head.word[RoundZBit];
  assign head_condition = cond_e'(head.word[CondLsb+:3]);
  assign head_register = head.word[RegisterLsb+:RegisterIndexWidth];
  assign head_operand = head.word[OperandLsb+:QubitWidth];
  assign head_value = head.word[ValueLsb+:RegisterWidth];
  assign head_target = head.word[TargetLsb+:ProgramAddrWidth];
  assign head_delay = head.word[TimeWidth-1:0];
  assign head_delay_high = head.word[WaitDelayWidth-1:TimeWidth];

  // Cursor minus timer is exact in the low part when the high part with its carry is 0 or -1.
  // Outside that window the cursor is at least 2^16 ahead (beyond the horizon for any 16-bit
  // delay) or at least 2^16 behind (early for any 16-bit delay), so the bounds decide exactly.
  assign high_zero = distance_high == '0;
  assign high_minus_one = distance_high == '1;
  assign high_one = distance_high == distance_high_t'(1);
  assign high_minus_two = distance_high == -distance_high_t'(2);
  assign carry_up = distance_carry_q == 2'sd1;
  assign carry_down = distance_carry_q == -2'sd1;
  assign carry_none = distance_carry_q == 2'sd0;

  assign near_zero = (carry_none && high_zero) || (carry_up && high_minus_one) ||
      (carry_down && high_one);
  assign near_minus = (carry_none && high_minus_one) || (carry_up && high_minus_two) ||
      (carry_down && high_zero);
  assign near = near_zero || near_minus;
  assign negative = (distance_high < 0 && !(carry_up && high_minus_one)) ||
      (carry_down && high_zero);
  assign distance = bound_t'($signed({near_minus, distance_low_q}));

  assign early = near ? distance < head.lead_bound : negative;
  assign beyond = near ? distance > head.horizon_bound : !negative;
  assign adjust = timed && asap_q && early;
  assign head_time = adjust ? timer_q[TimeWidth-1:0] + time_t'(Lead) : cursor_q + head_delay;
  assign moved = adjust || !head.delay_zero;

  // stall, wait and halt rules of the head
  assign timed = head.event_op || head.round_op;
  always_comb begin
    timed_stall = beyond;
    if (head.event_op) begin
      timed_stall = timed_stall || events.full[head_port];
    end else begin
      timed_stall = timed_stall || |(head_types & ~pending.room);
    end
  end
  assign timed_late = (early && !asap_q) ||
      (head.event_op && head.delay_zero && !adjust && port_at_cursor_q[head_port]);

  assign waits = head.measure || head.sync_op;
  assign timeout_hit = ctl.timeout != '0 && wait_count_q >= ctl.timeout;
  assign frame_halt = head.frame_wait && frame.invalid;
  always_comb begin
    if (head.sync_op) begin
      wait_ready = head.word[SourceBit] ? frame.current : trig_q;
    end else begin
      wait_ready = cond.ready && (!head.frame_wait || frame.current);
    end
  end

  always_comb begin
    unique case (head_condition)
      CondQubit, CondGroup: condition_value = cond.value;
      CondRegister: condition_value = register_zero_q[head_operand[RegisterIndexWidth-1:0]];
      CondTrigger: condition_value = trig_q;
      default: condition_value = 1'b1;
    endcase
  end
  assign branch_taken = condition_value ^ head.word[InvertBit];
  assign loop_taken   = !register_one_q[head_register];

  always_comb begin
    issue = 1'b0;
    halt_error = 1'b0;
    halt_program = 1'b0;
    halt_cause = CauseNone;
    if (active) begin
      if (head.past_end) begin
        halt_error = 1'b1;
        halt_cause = CauseAddress;
      end else if (head.illegal) begin
        halt_error = 1'b1;
        halt_cause = CauseIllegal;
      end else if (head.halt_op) begin
        halt_program = 1'b1;
        halt_cause   = CauseHalt;
      end else if (waits) begin
        if (timeout_hit) begin
          halt_error = 1'b1;
          halt_cause = CauseTimeout;
        end else if (frame_halt) begin
          halt_error = 1'b1;
          halt_cause = CauseFrame;
        end else begin
          issue = wait_ready;
        end
      end else if (timed) begin
        if (!timed_stall) begin
          if (timed_late) begin
            halt_error = 1'b1;
            halt_cause = CauseLate;
          end else begin
            issue = 1'b1;
          end
        end
      end else begin
        issue = 1'b1;
      end
    end
  end

  assign halt_late = halt_error && halt_cause == CauseLate;
  assign redirect  = issue && ((head.branch_op && branch_taken) || (head.loop_op && loop_taken));

  // a halt leaves the core draining until the event queues and the pending lists are empty
  assign drained   = events.empty && pending.idle;
  assign drain_end = (halt_program || state_q == StateDraining) && drained && !stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StateStopped;
      cause_q <= CauseNone;
      halt_time_q <= '0;
      pc_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= drain_end;
      if (start) begin
        state_q <= StateRunning;
        cause_q <= CauseNone;
        pc_q <= pc_t'(ctl.entry);
      end else if (stop) begin
        state_q <= StateStopped;
        cause_q <= CauseStop;
        halt_time_q <= timer_q;
      end else if (halt_error || halt_program) begin
        state_q <= (halt_error || drained) ? StateStopped : StateDraining;
        cause_q <= halt_cause;
        halt_time_q <= timer_q;
      end else begin
        if (drain_end) begin
          state_q <= StateStopped;
        end
        if (ctl.clear_errors) begin
          cause_q <= CauseNone;
        end
        if (issue) begin
          pc_q <= redirect ? pc_t'(head_target) : pc_q + 1'b1;
        end
      end
    end
  end

  // timer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (start) begin
      timer_q <= '0;
    end else if (!stopped) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // The high part takes its carry and the upper delay of a WAIT in its lower 16 bits only. The
  // carry out of those, -1, 0 or +1, picks the upper part or one of its two neighbours, which are
  // kept in registers of their own, so no carry runs through all 33 bits in one cycle.
  assign distance_high = {upper_q, lower_q};
  assign lower_carried = $signed({2'b00, lower_q}) + lower_t'(distance_carry_q);
  assign lower_with_wait = lower_carried + $signed({2'b00, head_delay_high});
  assign lower_next = (issue && head.wait_op) ? lower_with_wait : lower_carried;
  assign upper_carry = 2'(lower_next >>> HighDelayWidth);
  assign upper_up = upper_carry == 2'sd1;
  assign upper_down = upper_carry == -2'sd1;
  assign low_sum   = {2'b00, distance_low_q} + {2'b00, issue ? head_delay : time_t'(0)} - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asap_q <= 1'b0;
      cursor_q <= '0;
      port_at_cursor_q <= '0;
      distance_low_q <= '0;
      distance_carry_q <= '0;
      lower_q <= '0;
      upper_q <= '0;
      upper_plus_q <= upper_t'(1);
      upper_minus_q <= '1;
    end else if (start) begin
      asap_q <= 1'b0;
      cursor_q <= '0;
      port_at_cursor_q <= '0;
      distance_low_q <= '0;
      distance_carry_q <= '0;
      lower_q <= '0;
      upper_q <= '0;
      upper_plus_q <= upper_t'(1);
      upper_minus_q <= '1;
    end else if (!stopped) begin
      if (issue) begin
        cursor_q <= head_time;
        if (timed) begin
          asap_q <= 1'b0;
        end else if ((head.branch_op || head.sync_op) && head.word[AsapBit]) begin
          asap_q <= 1'b1;
        end
        if (moved) begin
          port_at_cursor_q <= '0;
        end
        if (head.event_op) begin
          port_at_cursor_q[head_port] <= 1'b1;
        end
      end
      if (issue && timed && adjust) begin
        distance_low_q <= time_t'(Lead - 1);
        distance_carry_q <= '0;
        lower_q <= '0;
        upper_q <= '0;
        upper_plus_q <= upper_t'(1);
        upper_minus_q <= '1;
      end else begin
        distance_low_q <= low_sum[TimeWidth-1:0];
        distance_carry_q <= low_sum[TimeWidth+:2];
        lower_q <= lower_next[HighDelayWidth-1:0];
        if (upper_up) begin
          upper_q <= upper_plus_q;
          upper_plus_q <= upper_plus_q + 1'b1;
          upper_minus_q <= upper_q;
        end else if (upper_down) begin
          upper_q <= upper_minus_q;
          upper_plus_q <= upper_q;
          upper_minus_q <= upper_minus_q - 1'b1;
        end
      end
    end
  end

  // counter registers with their zero and one flags
  assign register_next = head.set_op ? head_value : register_q[head_register] - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned r = 0; r < Registers; r++) begin
        register_q[r] <= '0;
      end
      register_zero_q <= '1;
      register_one_q  <= '0;
    end else if (issue && (head.set_op || head.loop_op)) begin
      register_q[head_register] <= register_next;
      register_zero_q[head_register] <= register_next == '0;
      register_one_q[head_register] <= register_next == RegisterWidth'(1);
    end
  end

  // cycles of the head since its earliest issue cycle
  always_ff @(posedge clk) begin
    if (!rst_n || !active || issue) begin
      wait_count_q <= '0;
    end else if (wait_count_q != '1) begin
      wait_count_q <= wait_count_q + 1'b1;
    end
  end

  // events and rounds
  assign events.push = issue && head.event_op;
  assign events.port = head_port;
  assign events.mask = head.word[MaskLsb+:MaskWidth];
  assign events.code = head.word[CodeLsb+:CodeWidth];
  assign events.event_time = head_time;
  assign events.flush = halt_error || stop;
  assign events.timer = timer_q[TimeWidth-1:0];

  assign pending.push = issue && head.round_op;
  assign pending.types = head_types;
  assign pending.final_round = head.word[RoundFinalBit];
  assign pending.from_data = head.word[RoundDataBit];
  assign pending.deadline = head_time;
  assign pending.start = start;
  assign pending.flush = halt_error || stop;
  assign pending.timer = timer_q[TimeWidth-1:0];

  // conditions and frame
  assign cond.valid = running && head_valid && head.measure && !head.illegal;
  assign cond.group = head_condition == CondGroup;
  assign cond.operand = (head_condition == CondGroup) ?
      qubit_t'(head_operand[GroupWidth-1:0]) : head_operand;
  assign cond.frame = (head_condition == CondGroup) ? frame_sel_e'(head.word[FrameLsb+:2]) :
      FrameNone;
  assign cond.consume = issue && head.measure;
  assign cond.start = start;
  assign frame.clear_core = issue && head.frame_clear_op;

  // status and counters
  assign ctl.state = state_q;
  assign ctl.cause = cause_q;
  assign ctl.pc = pc_q;
  assign ctl.halt_time = halt_time_q;

  assign counters.late = halt_late;
  assign counters.error = halt_error;
  assign counters.done = done_q;

endmodule
