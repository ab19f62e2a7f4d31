package sar_rfs_pkg;

  // patch
  localparam int unsigned QubitRows = 13;
  localparam int unsigned QubitCols = 13;
  localparam int unsigned DataQubits = 169;
  localparam int unsigned Checks = 84;
  localparam int unsigned CheckRows = 14;
  localparam int unsigned CheckSlots = 6;
  localparam int unsigned XCheckBase = 169;
  localparam int unsigned ZCheckBase = 253;
  localparam int unsigned Qubits = 337;
  localparam int unsigned QubitWidth = 9;
  localparam int unsigned CheckWidth = 7;

  // timing
  localparam int unsigned TimerWidth = 48;
  localparam int unsigned TimeWidth = 16;
  localparam int unsigned Lead = 4;
  localparam int unsigned Horizon = 16384;
  localparam int unsigned ResultLatency = 6;
  localparam int unsigned FrameLatency = 2;

  // program
  localparam int unsigned ProgramDepth = 4096;
  localparam int unsigned ProgramAddrWidth = 12;
  localparam int unsigned PcWidth = 13;
  localparam int unsigned InstrWidth = 64;
  localparam int unsigned Registers = 8;
  localparam int unsigned RegisterWidth = 16;
  localparam int unsigned RegisterIndexWidth = 3;
  localparam int unsigned DelayWidth = 16;
  localparam int unsigned WaitDelayWidth = 32;
  localparam int unsigned TimeoutWidth = 32;

  // events
  localparam int unsigned Ports = 16;
  localparam int unsigned PortWidth = 4;
  localparam int unsigned PortDepth = 8;
  localparam int unsigned MaskWidth = 32;
  localparam int unsigned CodeWidth = 8;

  // rounds and frame
  localparam int unsigned Types = 2;
  localparam int unsigned TypeX = 0;
  localparam int unsigned TypeZ = 1;
  localparam int unsigned PendingDepth = 4;
  localparam int unsigned RoundQueueDepth = 16;
  localparam int unsigned RoundIndexWidth = 32;
  localparam int unsigned RoundCountWidth = 32;
  localparam int unsigned RecordRoundsWidth = 5;
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupWidth = 2;
  localparam int unsigned GroupWords = 11;

  // streams
  localparam int unsigned IqWidth = 64;
  localparam int unsigned SampleWidth = 16;
  localparam int unsigned WeightWidth = 16;
  localparam int unsigned ThresholdWidth = 32;
  localparam int unsigned SynWidth = 128;
  localparam int unsigned RecordWidth = 256;

  // record fields
  localparam int unsigned RecordFailedBit = 170;
  localparam int unsigned RecordRoundsLsb = 212;

  // round beat fields
  localparam int unsigned SynFinalBit = 84;
  localparam int unsigned SynIndexLsb = 96;

  // counters
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned MissingWidth = 9;
  localparam int unsigned EventCountWidth = 5;

  // registers
  localparam int unsigned ApbAddrWidth = 16;
  localparam logic [31:0] IdValue = 32'h5246_5331;
  localparam logic [ApbAddrWidth-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 16'h0004;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 16'h0008;
  localparam logic [ApbAddrWidth-1:0] RegEntry = 16'h000C;
  localparam logic [ApbAddrWidth-1:0] RegTimeout = 16'h0010;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 16'h0014;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 16'h0018;
  localparam logic [ApbAddrWidth-1:0] RegHaltTimeLo = 16'h001C;
  localparam logic [ApbAddrWidth-1:0] RegHaltTimeHi = 16'h0020;
  localparam logic [ApbAddrWidth-1:0] RegSentX = 16'h0024;
  localparam logic [ApbAddrWidth-1:0] RegCoveredX = 16'h0028;
  localparam logic [ApbAddrWidth-1:0] RegSentZ = 16'h002C;
  localparam logic [ApbAddrWidth-1:0] RegCoveredZ = 16'h0030;
  localparam logic [ApbAddrWidth-1:0] RegCounters = 16'h0040;
  localparam logic [ApbAddrWidth-1:0] RegFrameX = 16'h0080;
  localparam logic [ApbAddrWidth-1:0] RegFrameZ = 16'h00A0;
  localparam logic [ApbAddrWidth-1:0] RegGroup = 16'h0100;
  localparam logic [ApbAddrWidth-1:0] RegTable = 16'h1000;
  localparam logic [ApbAddrWidth-1:0] RegProgram = 16'h8000;
  localparam int unsigned FrameWords = 6;
  localparam int unsigned GroupStride = 'h40;

  // control bits
  localparam int unsigned CtrlStart = 0;
  localparam int unsigned CtrlStop = 1;
  localparam int unsigned CtrlArm = 2;
  localparam int unsigned CtrlReadoutEn = 3;
  localparam int unsigned CtrlClearErrors = 4;
  localparam int unsigned CtrlFrameClear = 5;
  localparam int unsigned CtrlCounterClear = 6;

  // counters in register order
  typedef enum logic [3:0] {
    CntEvents    = 4'd0,
    CntLate      = 4'd1,
    CntIq        = 4'd2,
    CntIqDrop    = 4'd3,
    CntDuplicate = 4'd4,
    CntMissing   = 4'd5,
    CntRoundsX   = 4'd6,
    CntRoundsZ   = 4'd7,
    CntOverrun   = 4'd8,
    CntRecordsX  = 4'd9,
    CntRecordsZ  = 4'd10,
    CntFailed    = 4'd11
  } counter_e;
  localparam int unsigned Counters = 12;

  // sticky status bits
  localparam int unsigned IrqBits = 8;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqOverrun = 2;
  localparam int unsigned IrqInvalid = 3;
  localparam int unsigned IrqDrop = 4;
  localparam int unsigned IrqMissing = 5;
  localparam int unsigned IrqDuplicate = 6;
  localparam int unsigned IrqFailed = 7;

  typedef enum logic [1:0] {
    StateStopped  = 2'd0,
    StateRunning  = 2'd1,
    StateDraining = 2'd2
  } core_state_e;

  typedef enum logic [2:0] {
    CauseNone    = 3'd0,
    CauseHalt    = 3'd1,
    CauseLate    = 3'd2,
    CauseTimeout = 3'd3,
    CauseFrame   = 3'd4,
    CauseIllegal = 3'd5,
    CauseAddress = 3'd6,
    CauseStop    = 3'd7
  } cause_e;

  typedef enum logic [3:0] {
    OpEvent      = 4'd1,
    OpWait       = 4'd2,
    OpRound      = 4'd3,
    OpBranch     = 4'd4,
    OpSet        = 4'd5,
    OpLoop       = 4'd6,
    OpSync       = 4'd7,
    OpFrameClear = 4'd8,
    OpHalt       = 4'd9
  } opcode_e;

  typedef enum logic [2:0] {
    CondQubit    = 3'd0,
    CondGroup    = 3'd1,
    CondRegister = 3'd2,
    CondTrigger  = 3'd3,
    CondAlways   = 3'd4
  } cond_e;

  typedef enum logic [1:0] {
    FrameNone = 2'd0,
    FrameX    = 2'd1,
    FrameZ    = 2'd2
  } frame_sel_e;

  // instruction fields
  localparam int unsigned OpcodeLsb = 60;
  localparam int unsigned PortLsb = 56;
  localparam int unsigned CodeLsb = 48;
  localparam int unsigned MaskLsb = 16;
  localparam int unsigned RoundXBit = 59;
  localparam int unsigned RoundZBit = 58;
  localparam int unsigned RoundFinalBit = 57;
  localparam int unsigned RoundDataBit = 56;
  localparam int unsigned CondLsb = 57;
  localparam int unsigned InvertBit = 56;
  localparam int unsigned AsapBit = 55;
  localparam int unsigned FrameLsb = 53;
  localparam int unsigned OperandLsb = 32;
  localparam int unsigned TargetLsb = 16;
  localparam int unsigned RegisterLsb = 56;
  localparam int unsigned ValueLsb = 16;
  localparam int unsigned SourceBit = 59;

  typedef logic [QubitWidth-1:0] qubit_t;
  typedef logic [TimeWidth-1:0] time_t;
  typedef logic [TimerWidth-1:0] timer_t;
  typedef logic [PcWidth-1:0] pc_t;
  typedef logic [Types-1:0] types_t;
  typedef logic [Checks-1:0] round_bits_t;
  typedef logic [DataQubits-1:0] data_bits_t;
  typedef logic [Qubits-1:0] qubit_bits_t;

  // plaquette column of check (row, slot) in its own lattice
  function automatic int unsigned check_col(int unsigned row, int unsigned slot);
    return 2 * slot + 1 + (row % 2);
  endfunction

  // data qubits of decoder plaquette (row, col) as a mask in decoder numbering
  function automatic data_bits_t plaquette_data(int unsigned row, int unsigned col);
    data_bits_t mask;
    mask = '0;
    for (int unsigned dr = 0; dr < 2; dr++) begin
      for (int unsigned dc = 0; dc < 2; dc++) begin
        if (row + dr >= 1 && row + dr <= QubitRows && col + dc >= 1 && col + dc <= QubitCols) begin
          mask[(row + dr - 1) * QubitCols + col + dc - 1] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // decoder data qubit 13r + c to its patch qubit on the turned lattice, 13c + 12 - r
  function automatic int unsigned turn_qubit(int unsigned qubit);
    return (qubit % QubitCols) * QubitCols + (QubitRows - 1) - qubit / QubitCols;
  endfunction

  function automatic data_bits_t turn_mask(data_bits_t mask);
    data_bits_t turned;
    turned = '0;
    for (int unsigned q = 0; q < DataQubits; q++) begin
      turned[turn_qubit(q)] = mask[q];
    end
    return turned;
  endfunction

  // patch data qubits of check index c of one type
  function automatic data_bits_t check_data(int unsigned check_type, int unsigned check);
    data_bits_t mask;
    mask = plaquette_data(check / CheckSlots, check_col(check / CheckSlots, check % CheckSlots));
    return (check_type == TypeZ) ? turn_mask(mask) : mask;
  endfunction

endpackage
