package sar_bpd_pkg;

  // torus and code
  localparam int unsigned TorusRows = 12;
  localparam int unsigned TorusCols = 6;
  localparam int unsigned Positions = 72;
  localparam int unsigned Lanes = Positions;
  localparam int unsigned DataQubits = 144;
  localparam int unsigned CheckWeight = 6;
  localparam int unsigned SideEdges = 3;
  localparam int unsigned Observables = 12;
  localparam int unsigned CheckX = 0;
  localparam int unsigned CheckZ = 1;

  // detector edges: 0 to 5 data, then the measurement of the round before and of its own round
  localparam int unsigned DetectorEdges = 8;
  localparam int unsigned EdgeWidth = 3;
  localparam int unsigned EdgeMeasBelow = 6;
  localparam int unsigned EdgeMeasOwn = 7;

  // variable classes in pass order
  localparam int unsigned Classes = 3;
  localparam logic [1:0] ClassLeft = 2'd0;
  localparam logic [1:0] ClassRight = 2'd1;
  localparam logic [1:0] ClassMeas = 2'd2;

  // windows
  localparam int unsigned WindowRounds = 24;
  localparam int unsigned CommitRounds = 12;
  localparam int unsigned CarryRound = CommitRounds - 1;
  localparam int unsigned RoundWidth = 5;
  localparam int unsigned RingRounds = 36;
  localparam int unsigned RingWidth = 6;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned MinPassRounds = 6;
  localparam int unsigned RoundIndexWidth = 32;
  localparam int unsigned StampWidth = 32;

  // fixed-point formats
  localparam int unsigned MsgWidth = 6;
  localparam int unsigned MagWidth = 5;
  localparam int unsigned MsgMax = 31;
  localparam int unsigned MarginalWidth = 10;
  localparam int unsigned MarginalMax = 511;
  localparam int unsigned PriorWidth = 6;
  localparam int unsigned AlphaWidth = 4;
  localparam int unsigned StrengthWidth = 5;
  localparam int unsigned Strengths = 16;
  localparam int unsigned StrengthIndexWidth = 4;
  localparam int unsigned IterWidth = 6;
  localparam int unsigned LegWidth = 4;
  localparam int unsigned GlobalIterWidth = 10;
  localparam int unsigned BudgetWidth = 16;
  localparam int unsigned BudgetMin = 16;

  // pipeline contract, in cycles after the issue of a slot
  localparam int unsigned LatC2v = 2;
  localparam int unsigned LatV2c = 5;
  localparam int unsigned LatRowDone = 6;
  localparam int unsigned LatPassResult = 7;
  localparam int unsigned LatDecision = 8;
  localparam int unsigned LatRecord = 2;
  localparam int unsigned LatFree = 2;
  localparam int unsigned DrainCycles = 8;

  // round beat
  localparam int unsigned BeatWidth = 128;
  localparam int unsigned BeatFinalBit = 84;
  localparam int unsigned BeatIndexLsb = 96;

  // record
  localparam int unsigned RecordWidth = 256;
  localparam int unsigned RecObsLsb = 144;
  localparam int unsigned RecFirstLsb = 156;
  localparam int unsigned RecRoundsLsb = 188;
  localparam int unsigned RecFailedBit = 193;
  localparam int unsigned RecFinalBit = 194;
  localparam int unsigned RecLastBit = 195;
  localparam int unsigned RecCauseLsb = 196;
  localparam int unsigned RecLegLsb = 198;
  localparam int unsigned RecIterLsb = 202;

  typedef enum logic [1:0] {
    CauseNone     = 2'd0,
    CauseLegs     = 2'd1,
    CauseBudget   = 2'd2,
    CauseSequence = 2'd3
  } cause_e;

  // registers
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned HistBins = 16;
  localparam int unsigned MaskWords = 5;
  localparam logic [31:0] IdValue = 32'h5342_5044;
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegBudget = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegPrior = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegAlpha = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegStrength0 = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegIter = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegStrengthTable = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegCntWindows = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegCntConverged = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegCntFailed = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegCntBudget = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] RegCntSeqErr = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegCntBeats = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegLatLast = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegLatMax = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegHistIter = 12'h080;
  localparam logic [ApbAddrWidth-1:0] RegHistLat = 12'h0C0;
  localparam logic [ApbAddrWidth-1:0] RegObsMask = 12'h100;
  localparam int unsigned ObsMaskStride = 32;

  // reset values
  localparam logic [31:0] CtrlReset = 32'h0000_0001;
  localparam logic [BudgetWidth-1:0] BudgetReset = 16'd6400;
  localparam logic signed [PriorWidth-1:0] PriorReset = 6'sd12;
  localparam logic [AlphaWidth-1:0] AlphaReset = 4'd6;
  localparam logic signed [StrengthWidth-1:0] Strength0Reset = 5'sd0;
  localparam logic [IterWidth-1:0] T0Reset = 6'd16;
  localparam logic [IterWidth-1:0] TReset = 6'd8;
  localparam logic [LegWidth-1:0] LegsReset = 4'd8;
  localparam logic [31:0] StrengthTableReset[4] = '{
      32'h0003_1E05,
      32'h0102_1F04,
      32'h0104_1E05,
      32'h0002_1F03
  };

  // one pass slot: a class of variables of one window round, on all 72 lanes at once
  typedef struct packed {
    logic                  valid;
    logic [RoundWidth-1:0] round;
    logic [1:0]            cls;
    logic                  zero;          // iteration 0 of the window, check messages are zero
    logic                  parity;        // iteration number mod 2
    logic [LegWidth-1:0]   leg;
    logic                  pass_first;    // slot (0, left) of a pass
    logic                  pass_last;     // slot (R - 1, measurement) of a pass
    logic                  top;           // window round R - 1
    logic                  final_window;
    logic                  commit;        // window round below C
    logic                  carry;         // window round 11 of a window that is not final
  } slot_t;

  // a declared window or closing record
  typedef struct packed {
    logic                       closing;
    logic                       final_window;
    logic [RoundIndexWidth-1:0] first;
    logic [RoundWidth-1:0]      rounds;        // R, or the rounds a closing record reports
    logic [RingWidth-1:0]       base;          // ring entry of window round 0
    logic [StampWidth-1:0]      stamp;         // cycle in which the completing beat was taken
  } window_t;

  typedef logic signed [MsgWidth-1:0] msg_t;
  typedef logic signed [MarginalWidth-1:0] marginal_t;

  // torus arithmetic
  function automatic int unsigned position(int i, int j);
    int row;
    int col;
    int unsigned index;
    row = ((i % int'(TorusRows)) + int'(TorusRows)) % int'(TorusRows);
    col = ((j % int'(TorusCols)) + int'(TorusCols)) % int'(TorusCols);
    index = row * int'(TorusCols) + col;
    return index;
  endfunction

  function automatic int edge_row_offset(int unsigned check_type, int unsigned edge_index);
    case (edge_index)
      0: return (check_type == CheckX) ? 3 : 0;
      1: return (check_type == CheckX) ? 0 : -1;
      2: return (check_type == CheckX) ? 0 : -2;
      3: return (check_type == CheckX) ? 0 : -3;
      4: return (check_type == CheckX) ? 1 : 0;
      default: return (check_type == CheckX) ? 2 : 0;
    endcase
  endfunction

  function automatic int edge_col_offset(int unsigned check_type, int unsigned edge_index);
    case (edge_index)
      0: return (check_type == CheckX) ? 0 : -3;
      1: return (check_type == CheckX) ? 1 : 0;
      2: return (check_type == CheckX) ? 2 : 0;
      3: return (check_type == CheckX) ? 3 : 0;
      4: return (check_type == CheckX) ? 0 : -1;
      default: return (check_type == CheckX) ? 0 : -2;
    endcase
  endfunction

  // position of the qubit on edge 0 to 5 of the check at position check
  function automatic int unsigned qubit_of_check(int unsigned check_type, int unsigned edge_index,
                                                 int unsigned check);
    return position(
        int'(check / TorusCols) + edge_row_offset(
            check_type, edge_index
        ),
        int'(check % TorusCols) + edge_col_offset(
            check_type, edge_index)
    );
  endfunction

  // position of the check that holds the qubit at position qubit on its edge 0 to 5
  function automatic int unsigned check_of_qubit(int unsigned check_type, int unsigned edge_index,
                                                 int unsigned qubit);
    return position(
        int'(qubit / TorusCols) - edge_row_offset(
            check_type, edge_index
        ),
        int'(qubit % TorusCols) - edge_col_offset(
            check_type, edge_index)
    );
  endfunction

  // data qubit index of the qubit on edge 0 to 5 of a check
  function automatic int unsigned data_qubit(int unsigned check_type, int unsigned edge_index,
                                             int unsigned check);
    return qubit_of_check(check_type, edge_index, check) +
        ((edge_index < SideEdges) ? 0 : Positions);
  endfunction

  // strength table entry of a variable in a leg from 1 on
  function automatic logic [StrengthIndexWidth-1:0] strength_index(
      logic [6:0] pos, logic [1:0] cls, logic [RoundWidth-1:0] round, logic [LegWidth-1:0] leg);
    logic [StrengthIndexWidth-1:0] sum;
    sum = StrengthIndexWidth'(pos * 5) + StrengthIndexWidth'(cls * 3) +
          StrengthIndexWidth'(round * 7) + StrengthIndexWidth'(leg * 11);
    return sum;
  endfunction

  function automatic logic signed [MsgWidth-1:0] sat_msg(logic signed [MarginalWidth+2:0] value);
    if (value > $signed((MarginalWidth + 3)'(MsgMax))) return MsgWidth'(MsgMax);
    if (value < -$signed((MarginalWidth + 3)'(MsgMax))) return -MsgWidth'(MsgMax);
    return value[MsgWidth-1:0];
  endfunction

  function automatic marginal_t sat_marginal(logic signed [MarginalWidth+6:0] value);
    if (value > $signed((MarginalWidth + 7)'(MarginalMax))) return MarginalWidth'(MarginalMax);
    if (value < -$signed((MarginalWidth + 7)'(MarginalMax))) return -MarginalWidth'(MarginalMax);
    return value[MarginalWidth-1:0];
  endfunction

endpackage
