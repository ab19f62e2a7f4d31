package sar_rfs_core_pkg;
  import sar_rfs_pkg::*;

  // instruction queue between the program memory and issue
  localparam int unsigned QueueDepth = 3;
  localparam int unsigned QueueCountWidth = 2;

  // cursor minus timer, split at the event time width
  localparam int unsigned DistanceHighWidth = TimerWidth + 1 - TimeWidth;
  localparam int unsigned BoundWidth = TimeWidth + 2;

  typedef logic signed [BoundWidth-1:0] bound_t;

  typedef struct packed {
    logic past_end;
    logic illegal;
    logic event_op;
    logic wait_op;
    logic round_op;
    logic branch_op;
    logic set_op;
    logic loop_op;
    logic sync_op;
    logic frame_clear_op;
    logic halt_op;
    logic measure;
    logic frame_wait;
    logic delay_zero;
    bound_t lead_bound;
    bound_t horizon_bound;
    logic [InstrWidth-1:0] word;
  } instr_t;

  // opcode decode, illegal encodings and the two time bounds of a 16-bit delay
  function automatic instr_t predecode(logic [InstrWidth-1:0] word, logic past_end);
    instr_t instr;
    logic [3:0] opcode;
    logic [2:0] condition;
    logic [1:0] frame;
    logic [QubitWidth-1:0] operand;
    logic [WaitDelayWidth-1:0] delay;

    opcode = word[OpcodeLsb+:4];
    condition = word[CondLsb+:3];
    frame = word[FrameLsb+:2];
    operand = word[OperandLsb+:QubitWidth];
    delay = (opcode == OpWait) ? word[WaitDelayWidth-1:0] :
        {{(WaitDelayWidth - DelayWidth) {1'b0}}, word[DelayWidth-1:0]};

    instr = '0;
    instr.past_end = past_end;
    instr.word = word;
    if (!past_end) begin
      instr.event_op = opcode == OpEvent;
      instr.wait_op = opcode == OpWait;
      instr.round_op = opcode == OpRound;
      instr.branch_op = opcode == OpBranch;
      instr.set_op = opcode == OpSet;
      instr.loop_op = opcode == OpLoop;
      instr.sync_op = opcode == OpSync;
      instr.frame_clear_op = opcode == OpFrameClear;
      instr.halt_op = opcode == OpHalt;
      instr.illegal = opcode == 4'd0 || opcode > OpHalt ||
          (opcode == OpRound && !word[RoundXBit] && !word[RoundZBit]) ||
          (opcode == OpBranch && (condition > CondAlways ||
          (condition == CondGroup && frame == 2'd3) ||
          (condition == CondQubit && 32'(operand) >= Qubits)));
      instr.measure = opcode == OpBranch && (condition == CondQubit || condition == CondGroup);
      instr.frame_wait = (opcode == OpBranch && condition == CondGroup && frame != FrameNone) ||
          (opcode == OpSync && word[SourceBit]);
    end
    instr.delay_zero = delay == '0;
    instr.lead_bound = bound_t'(Lead) - bound_t'(word[DelayWidth-1:0]);
    instr.horizon_bound = bound_t'(Horizon) - bound_t'(word[DelayWidth-1:0]);
    return instr;
  endfunction

endpackage
