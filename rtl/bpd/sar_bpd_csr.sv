module sar_bpd_csr
  import sar_bpd_pkg::*;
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

    sar_bpd_cfg_if.csr cfg,
    sar_bpd_evt_if.csr evt
);

  localparam int unsigned WordWidth = ApbAddrWidth - 2;
  localparam int unsigned StrengthWords = Strengths / 4;
  localparam int unsigned Counters = 6;
  localparam int unsigned CounterIndexWidth = $clog2(Counters);
  localparam int unsigned BinWidth = $clog2(HistBins);
  localparam int unsigned ShiftWidth = 4;
  localparam int unsigned Shifts = 2 ** ShiftWidth;
  localparam int unsigned MaskWordWidth = $clog2(MaskWords);
  localparam int unsigned MaskIndexWidth = $clog2(Observables);
  localparam int unsigned MaskStrideWords = ObsMaskStride / 4;
  localparam int unsigned MaskPadWidth = 32 * (2 ** MaskWordWidth);

  typedef logic [WordWidth-1:0] word_t;

  localparam word_t WordId = word_t'(RegId >> 2);
  localparam word_t WordCtrl = word_t'(RegCtrl >> 2);
  localparam word_t WordStatus = word_t'(RegStatus >> 2);
  localparam word_t WordBudget = word_t'(RegBudget >> 2);
  localparam word_t WordPrior = word_t'(RegPrior >> 2);
  localparam word_t WordAlpha = word_t'(RegAlpha >> 2);
  localparam word_t WordStrength0 = word_t'(RegStrength0 >> 2);
  localparam word_t WordIter = word_t'(RegIter >> 2);
  localparam word_t WordStrengthTable = word_t'(RegStrengthTable >> 2);
  localparam word_t WordCounters = word_t'(RegCntWindows >> 2);
  localparam word_t WordLatLast = word_t'(RegLatLast >> 2);
  localparam word_t WordLatMax = word_t'(RegLatMax >> 2);
  localparam word_t WordIrqStatus = word_t'(RegIrqStatus >> 2);
  localparam word_t WordIrqEnable = word_t'(RegIrqEnable >> 2);
  localparam word_t WordHistIter = word_t'(RegHistIter >> 2);
  localparam word_t WordHistLat = word_t'(RegHistLat >> 2);
  localparam word_t WordObsMask = word_t'(RegObsMask >> 2);
  localparam word_t WordObsEnd = WordObsMask + word_t'(Observables * MaskStrideWords);

  // CTRL fields
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlClear = 1;
  localparam int unsigned CtrlLatShiftLsb = 8;
  localparam int unsigned CtrlIterShiftLsb = 12;

  // ITER fields
  localparam int unsigned IterTLsb = 8;
  localparam int unsigned IterLegsLsb = 16;

  // counters in register order
  localparam int unsigned CntWindows = 0;
  localparam int unsigned CntConverged = 1;
  localparam int unsigned CntFailed = 2;
  localparam int unsigned CntBudget = 3;
  localparam int unsigned CntSeqErr = 4;
  localparam int unsigned CntBeats = 5;

  // IRQ_STATUS bits
  localparam int unsigned IrqBits = 4;
  localparam int unsigned IrqRecord = 0;
  localparam int unsigned IrqFailed = 1;
  localparam int unsigned IrqBudget = 2;
  localparam int unsigned IrqSeq = 3;

  localparam logic [BudgetWidth-1:0] BudgetFloor = BudgetWidth'(BudgetMin);

  // register groups of an access
  typedef enum logic [2:0] {
    GroupSingle   = 3'd0,
    GroupMask     = 3'd1,
    GroupHistLat  = 3'd2,
    GroupHistIter = 3'd3,
    GroupCounter  = 3'd4,
    GroupStrength = 3'd5
  } group_e;

  function automatic logic [IterWidth-1:0] iter_floor(logic [IterWidth-1:0] value);
    return (value == '0) ? IterWidth'(1) : value;
  endfunction

  // Histogram bin of value >> shift, with the shift as a one-hot pick and a mask of the bits
  // that reach past the last bin, both registered with the shift.
  function automatic logic [BinWidth-1:0] hist_bin(
      logic [StampWidth-1:0] value, logic [Shifts-1:0] pick, logic [StampWidth-1:0] over);
    logic [BinWidth-1:0] low;
    for (int unsigned k = 0; k < BinWidth; k++) begin
      low[k] = |(pick & value[k+:Shifts]);
    end
    return (|(value & over)) ? BinWidth'(HistBins - 1) : low;
  endfunction

  function automatic logic [Shifts-1:0] shift_pick(logic [ShiftWidth-1:0] shift);
    return Shifts'(1) << shift;
  endfunction

  function automatic logic [StampWidth-1:0] shift_over(logic [ShiftWidth-1:0] shift);
    return '1 << (int'(shift) + BinWidth);
  endfunction

  // setup-phase decode
  logic                                           setup;
  word_t                                          word;
  logic                                           in_hist;
  logic                                           in_mask;
  logic                                           mapped;
  logic                                           writable;
  logic                                           parameter_word;
  group_e                                         group;
  logic        [MaskIndexWidth+MaskWordWidth-1:0] mask_offset;
  logic        [           CounterIndexWidth-1:0] counter_index;

  word_t                                          word_q;
  logic                                           write_q;
  logic                                           error_q;
  logic                                           parameter_q;
  logic                                           clear_write_q;
  group_e                                         group_q;
  logic        [              MaskIndexWidth-1:0] mask_index_q;
  logic        [               MaskWordWidth-1:0] mask_word_q;
  logic        [           CounterIndexWidth-1:0] counter_index_q;

  // access phase
  logic                                           access;
  logic                                           write_ok;
  logic                                           clear;
  logic                                           cleared_q;

  // control and interrupt
  logic                                           enable_q;
  logic        [                  ShiftWidth-1:0] lat_shift_q;
  logic        [                  ShiftWidth-1:0] iter_shift_q;
  logic        [                      Shifts-1:0] lat_pick_q;
  logic        [                  StampWidth-1:0] lat_over_q;
  logic        [                      Shifts-1:0] iter_pick_q;
  logic        [                  StampWidth-1:0] iter_over_q;
  logic        [                     IrqBits-1:0] irq_enable_q;
  logic        [                     IrqBits-1:0] irq_status_q;
  logic        [                     IrqBits-1:0] irq_set;
  logic        [                     IrqBits-1:0] irq_clear;

  // shadow registers
  logic        [                 BudgetWidth-1:0] budget_q;
  logic signed [                  PriorWidth-1:0] prior_data_q;
  logic signed [                  PriorWidth-1:0] prior_meas_q;
  logic        [                  AlphaWidth-1:0] alpha_q;
  logic signed [               StrengthWidth-1:0] strength0_q;
  logic signed [               StrengthWidth-1:0] strength_q          [           Strengths];
  logic        [                   IterWidth-1:0] t0_q;
  logic        [                   IterWidth-1:0] t_q;
  logic        [                    LegWidth-1:0] legs_q;
  logic        [                  DataQubits-1:0] obs_mask_q          [         Observables];
  logic                                           pending_q;
  logic        [                 BudgetWidth-1:0] budget_merged;

  // active copies
  logic        [                 BudgetWidth-1:0] budget_active_q;
  logic signed [                  PriorWidth-1:0] prior_data_active_q;
  logic signed [                  PriorWidth-1:0] prior_meas_active_q;
  logic        [                  AlphaWidth-1:0] alpha_active_q;
  logic signed [               StrengthWidth-1:0] strength0_active_q;
  logic signed [               StrengthWidth-1:0] strength_active_q   [           Strengths];
  logic        [                   IterWidth-1:0] t0_active_q;
  logic        [                   IterWidth-1:0] t_active_q;
  logic        [                    LegWidth-1:0] legs_active_q;
  logic        [                  DataQubits-1:0] obs_mask_active_q   [         Observables];

  // statistics
  logic        [                    Counters-1:0] count_inc;
  logic        [                CounterWidth-1:0] count               [            Counters];
  logic                                           window_record;
  logic                                           converged_record;
  logic        [                  StampWidth-1:0] iter_count;
  logic        [                    BinWidth-1:0] iter_bin;
  logic        [                    BinWidth-1:0] lat_bin;
  logic        [                    HistBins-1:0] hist_iter_inc;
  logic        [                    HistBins-1:0] hist_lat_inc;
  logic        [                CounterWidth-1:0] hist_iter           [            HistBins];
  logic        [                CounterWidth-1:0] hist_lat            [            HistBins];
  logic        [                  StampWidth-1:0] lat_last_q;
  logic        [                  StampWidth-1:0] lat_max_q;
  logic        [                  StampWidth-1:0] lat_last;
  logic        [                  StampWidth-1:0] lat_max;

  // read
  logic        [                            31:0] status;
  logic        [                            31:0] strength_word       [       StrengthWords];
  logic        [                MaskPadWidth-1:0] mask_padded;
  logic        [                  DataQubits-1:0] mask_words          [   2**MaskIndexWidth];
  logic        [                CounterWidth-1:0] count_words         [2**CounterIndexWidth];
  logic        [                            31:0] read_value;

  // apb
  assign setup = psel && !penable;
  assign word = paddr[ApbAddrWidth-1:2];
  assign in_hist = word >= WordHistIter && word < WordObsMask;
  assign in_mask = word >= WordObsMask && word < WordObsEnd &&
      word[MaskWordWidth-1:0] < MaskWordWidth'(MaskWords);

  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    parameter_word = 1'b0;
    unique case (word)
      WordCtrl, WordIrqStatus, WordIrqEnable: writable = 1'b1;
      WordBudget, WordPrior, WordAlpha, WordStrength0, WordIter: begin
        writable = 1'b1;
        parameter_word = 1'b1;
      end
      WordStrengthTable, WordStrengthTable + 1, WordStrengthTable + 2, WordStrengthTable + 3: begin
        writable = 1'b1;
        parameter_word = 1'b1;
      end
      WordId, WordStatus, WordLatLast, WordLatMax: ;
      default: begin
        mapped = in_hist || in_mask ||
            (word >= WordCounters && word < WordCounters + word_t'(Counters));
        writable = in_mask;
        parameter_word = in_mask;
      end
    endcase
  end

  // group decode, in the order of precedence of a read
  always_comb begin
    if (in_mask) begin
      group = GroupMask;
    end else if (word >= WordHistLat) begin
      group = GroupHistLat;
    end else if (word >= WordHistIter) begin
      group = GroupHistIter;
    end else if (word >= WordCounters && word < WordCounters + word_t'(Counters)) begin
      group = GroupCounter;
    end else if (word >= WordStrengthTable && word < WordCounters) begin
      group = GroupStrength;
    end else begin
      group = GroupSingle;
    end
  end

  assign mask_offset   = (MaskIndexWidth + MaskWordWidth)'(word - WordObsMask);
  assign counter_index = CounterIndexWidth'(word - WordCounters);

  // The access phase uses the decode of its setup phase, which APB holds stable. A setup phase
  // loads these registers in reset too, because an access in the first cycle after reset has its
  // setup phase in the last reset cycle.
  always_ff @(posedge clk) begin
    if (setup) begin
      word_q <= word;
      write_q <= pwrite;
      error_q <= !mapped || (pwrite && !writable);
      parameter_q <= pwrite && parameter_word;
      clear_write_q <= pwrite && word == WordCtrl;
      group_q <= group;
      mask_index_q <= mask_offset[MaskWordWidth+:MaskIndexWidth];
      mask_word_q <= mask_offset[MaskWordWidth-1:0];
      counter_index_q <= counter_index;
    end else if (!rst_n) begin
      word_q <= '0;
      write_q <= 1'b0;
      error_q <= 1'b0;
      parameter_q <= 1'b0;
      clear_write_q <= 1'b0;
      group_q <= GroupSingle;
      mask_index_q <= '0;
      mask_word_q <= '0;
      counter_index_q <= '0;
    end
  end

  assign access   = psel && penable && rst_n;
  assign pready   = access;
  assign pslverr  = access && error_q;
  assign write_ok = access && write_q && !error_q;

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= CtrlReset[CtrlEnable];
      lat_shift_q <= CtrlReset[CtrlLatShiftLsb+:ShiftWidth];
      iter_shift_q <= CtrlReset[CtrlIterShiftLsb+:ShiftWidth];
      lat_pick_q <= shift_pick(CtrlReset[CtrlLatShiftLsb+:ShiftWidth]);
      lat_over_q <= shift_over(CtrlReset[CtrlLatShiftLsb+:ShiftWidth]);
      iter_pick_q <= shift_pick(CtrlReset[CtrlIterShiftLsb+:ShiftWidth]);
      iter_over_q <= shift_over(CtrlReset[CtrlIterShiftLsb+:ShiftWidth]);
      irq_enable_q <= '0;
    end else if (write_ok) begin
      if (word_q == WordCtrl && pstrb[0]) begin
        enable_q <= pwdata[CtrlEnable];
      end
      if (word_q == WordCtrl && pstrb[1]) begin
        lat_shift_q  <= pwdata[CtrlLatShiftLsb+:ShiftWidth];
        iter_shift_q <= pwdata[CtrlIterShiftLsb+:ShiftWidth];
        lat_pick_q   <= shift_pick(pwdata[CtrlLatShiftLsb+:ShiftWidth]);
        lat_over_q   <= shift_over(pwdata[CtrlLatShiftLsb+:ShiftWidth]);
        iter_pick_q  <= shift_pick(pwdata[CtrlIterShiftLsb+:ShiftWidth]);
        iter_over_q  <= shift_over(pwdata[CtrlIterShiftLsb+:ShiftWidth]);
      end
      if (word_q == WordIrqEnable && pstrb[0]) begin
        irq_enable_q <= pwdata[IrqBits-1:0];
      end
    end
  end

  // The setup phase decodes a write of CTRL, and the clear reaches the counters from a register
  // in the next cycle, where they read zero.
  assign clear = access && clear_write_q && pstrb[0] && pwdata[CtrlClear];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else begin
      cleared_q <= clear;
    end
  end

  assign cfg.enable = enable_q;

  // shadow registers; minimums apply after the byte strobes
  always_comb begin
    budget_merged = budget_q;
    for (int unsigned b = 0; b < BudgetWidth / 8; b++) begin
      if (pstrb[b]) begin
        budget_merged[8*b+:8] = pwdata[8*b+:8];
      end
    end
    if (budget_merged < BudgetFloor) begin
      budget_merged = BudgetFloor;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_q <= BudgetReset;
      prior_data_q <= PriorReset;
      prior_meas_q <= PriorReset;
      alpha_q <= AlphaReset;
      strength0_q <= Strength0Reset;
      t0_q <= T0Reset;
      t_q <= TReset;
      legs_q <= LegsReset;
      for (int unsigned w = 0; w < StrengthWords; w++) begin
        for (int unsigned b = 0; b < 4; b++) begin
          strength_q[4*w+b] <= StrengthTableReset[w][8*b+:StrengthWidth];
        end
      end
      for (int unsigned j = 0; j < Observables; j++) begin
        obs_mask_q[j] <= '0;
      end
    end else if (write_ok) begin
      if (word_q == WordBudget) begin
        budget_q <= budget_merged;
      end
      if (word_q == WordPrior && pstrb[0]) begin
        prior_data_q <= pwdata[PriorWidth-1:0];
      end
      if (word_q == WordPrior && pstrb[1]) begin
        prior_meas_q <= pwdata[8+:PriorWidth];
      end
      if (word_q == WordAlpha && pstrb[0]) begin
        alpha_q <= pwdata[AlphaWidth-1:0];
      end
      if (word_q == WordStrength0 && pstrb[0]) begin
        strength0_q <= pwdata[StrengthWidth-1:0];
      end
      if (word_q == WordIter && pstrb[0]) begin
        t0_q <= iter_floor(pwdata[IterWidth-1:0]);
      end
      if (word_q == WordIter && pstrb[1]) begin
        t_q <= iter_floor(pwdata[IterTLsb+:IterWidth]);
      end
      if (word_q == WordIter && pstrb[2]) begin
        legs_q <= (pwdata[IterLegsLsb+:LegWidth] == '0) ? LegWidth'(1) :
            pwdata[IterLegsLsb+:LegWidth];
      end
      for (int unsigned w = 0; w < StrengthWords; w++) begin
        for (int unsigned b = 0; b < 4; b++) begin
          if (word_q == WordStrengthTable + word_t'(w) && pstrb[b]) begin
            strength_q[4*w+b] <= pwdata[8*b+:StrengthWidth];
          end
        end
      end
      for (int unsigned j = 0; j < Observables; j++) begin
        for (int unsigned i = 0; i < DataQubits; i++) begin
          if (group_q == GroupMask && mask_index_q == MaskIndexWidth'(j) &&
              mask_word_q == MaskWordWidth'(i / 32) && pstrb[(i%32)/8]) begin
            obs_mask_q[j][i] <= pwdata[i%32];
          end
        end
      end
    end
  end

  // A write in the start cycle sets PENDING again, because the window takes the old value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (write_ok && parameter_q && pstrb != '0) begin
      pending_q <= 1'b1;
    end else if (cfg.take) begin
      pending_q <= 1'b0;
    end
  end

  // active copies, taken at the end of the start cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_active_q <= BudgetReset;
      prior_data_active_q <= PriorReset;
      prior_meas_active_q <= PriorReset;
      alpha_active_q <= AlphaReset;
      strength0_active_q <= Strength0Reset;
      t0_active_q <= T0Reset;
      t_active_q <= TReset;
      legs_active_q <= LegsReset;
      for (int unsigned w = 0; w < StrengthWords; w++) begin
        for (int unsigned b = 0; b < 4; b++) begin
          strength_active_q[4*w+b] <= StrengthTableReset[w][8*b+:StrengthWidth];
        end
      end
      for (int unsigned j = 0; j < Observables; j++) begin
        obs_mask_active_q[j] <= '0;
      end
    end else if (cfg.take) begin
      budget_active_q <= budget_q;
      prior_data_active_q <= prior_data_q;
      prior_meas_active_q <= prior_meas_q;
      alpha_active_q <= alpha_q;
      strength0_active_q <= strength0_q;
      t0_active_q <= t0_q;
      t_active_q <= t_q;
      legs_active_q <= legs_q;
      strength_active_q <= strength_q;
      obs_mask_active_q <= obs_mask_q;
    end
  end

  assign cfg.budget = budget_active_q;
  assign cfg.prior_data = prior_data_active_q;
  assign cfg.prior_meas = prior_meas_active_q;
  assign cfg.alpha = alpha_active_q;
  assign cfg.strength0 = strength0_active_q;
  assign cfg.strength = strength_active_q;
  assign cfg.t0 = t0_active_q;
  assign cfg.t = t_active_q;
  assign cfg.legs = legs_active_q;
  assign cfg.obs_mask = obs_mask_active_q;

  // counters; the events arrive registered once by their sources
  assign window_record = evt.record && !evt.record_closing;
  assign converged_record = evt.record && evt.record_cause == CauseNone;

  always_comb begin
    count_inc = '0;
    count_inc[CntWindows] = window_record;
    count_inc[CntConverged] = converged_record;
    count_inc[CntFailed] = window_record &&
        (evt.record_cause == CauseLegs || evt.record_cause == CauseBudget);
    count_inc[CntBudget] = evt.record && evt.record_cause == CauseBudget;
    count_inc[CntSeqErr] = evt.seq_error;
    count_inc[CntBeats] = evt.beat;
  end

  for (genvar i = 0; i < Counters; i++) begin : g_count
    sar_bpd_csr_counter #(
        .WIDTH(CounterWidth)
    ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .cleared  (cleared_q),
        .increment(count_inc[i]),
        .value    (count[i])
    );
  end

  // histograms; the iteration bins count n + 1
  assign iter_count = StampWidth'(evt.record_iteration) + 1'b1;
  assign iter_bin = hist_bin(iter_count, iter_pick_q, iter_over_q);
  assign lat_bin = hist_bin(evt.record_latency, lat_pick_q, lat_over_q);

  always_comb begin
    hist_iter_inc = '0;
    hist_lat_inc = '0;
    hist_iter_inc[iter_bin] = converged_record;
    hist_lat_inc[lat_bin] = window_record;
  end

  for (genvar b = 0; b < HistBins; b++) begin : g_hist
    sar_bpd_csr_counter #(
        .WIDTH(CounterWidth)
    ) u_iter (
        .clk      (clk),
        .rst_n    (rst_n),
        .cleared  (cleared_q),
        .increment(hist_iter_inc[b]),
        .value    (hist_iter[b])
    );

    sar_bpd_csr_counter #(
        .WIDTH(CounterWidth)
    ) u_lat (
        .clk      (clk),
        .rst_n    (rst_n),
        .cleared  (cleared_q),
        .increment(hist_lat_inc[b]),
        .value    (hist_lat[b])
    );
  end

  // latency, cleared as the counters
  assign lat_last = cleared_q ? '0 : lat_last_q;
  assign lat_max  = cleared_q ? '0 : lat_max_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lat_last_q <= '0;
      lat_max_q  <= '0;
    end else if (window_record) begin
      lat_last_q <= evt.record_latency;
      lat_max_q  <= (cleared_q || evt.record_latency > lat_max_q) ? evt.record_latency : lat_max;
    end else begin
      lat_last_q <= lat_last;
      lat_max_q  <= lat_max;
    end
  end

  // interrupt, a set wins over a clear in the same cycle
  always_comb begin
    irq_set = '0;
    irq_set[IrqRecord] = evt.record;
    irq_set[IrqFailed] = count_inc[CntFailed];
    irq_set[IrqBudget] = count_inc[CntBudget];
    irq_set[IrqSeq] = evt.seq_error;
  end

  assign irq_clear = (write_ok && word_q == WordIrqStatus && pstrb[0]) ? pwdata[IrqBits-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq = rst_n && (irq_status_q & irq_enable_q) != '0;

  // read
  always_comb begin
    status = '0;
    status[0] = evt.resync;
    status[1] = evt.run;
    status[2] = evt.busy;
    status[3] = evt.record_waiting;
    status[4] = pending_q;
    status[8+:RingWidth] = evt.rounds;
    status[18:16] = evt.queued;
  end

  always_comb begin
    for (int unsigned w = 0; w < StrengthWords; w++) begin
      strength_word[w] = '0;
      for (int unsigned b = 0; b < 4; b++) begin
        strength_word[w][8*b+:StrengthWidth] = strength_q[4*w+b];
      end
    end
  end

  // padded to whole powers of two, so that every index reads a defined word
  always_comb begin
    for (int unsigned j = 0; j < 2 ** MaskIndexWidth; j++) begin
      mask_words[j] = (j < Observables) ? obs_mask_q[j] : '0;
    end
    for (int unsigned i = 0; i < 2 ** CounterIndexWidth; i++) begin
      count_words[i] = (i < Counters) ? count[i] : '0;
    end
  end

  assign mask_padded = MaskPadWidth'(mask_words[mask_index_q]);

  // the group and the indexes come decoded from the setup phase
  always_comb begin
    read_value = '0;
    if (group_q == GroupMask) begin
      read_value = mask_padded[32*mask_word_q+:32];
    end else if (group_q == GroupHistLat) begin
      read_value = hist_lat[word_q[BinWidth-1:0]];
    end else if (group_q == GroupHistIter) begin
      read_value = hist_iter[word_q[BinWidth-1:0]];
    end else if (group_q == GroupCounter) begin
      read_value = count_words[counter_index_q];
    end else if (group_q == GroupStrength) begin
      read_value = strength_word[word_q[1:0]];
    end else begin
      unique case (word_q)
        WordId: read_value = IdValue;
        WordCtrl: begin
          read_value[CtrlEnable] = enable_q;
          read_value[CtrlLatShiftLsb+:ShiftWidth] = lat_shift_q;
          read_value[CtrlIterShiftLsb+:ShiftWidth] = iter_shift_q;
        end
        WordStatus: read_value = status;
        WordBudget: read_value[BudgetWidth-1:0] = budget_q;
        WordPrior: begin
          read_value[PriorWidth-1:0] = prior_data_q;
          read_value[8+:PriorWidth]  = prior_meas_q;
        end
        WordAlpha: read_value[AlphaWidth-1:0] = alpha_q;
        WordStrength0: read_value[StrengthWidth-1:0] = strength0_q;
        WordIter: begin
          read_value[IterWidth-1:0] = t0_q;
          read_value[IterTLsb+:IterWidth] = t_q;
          read_value[IterLegsLsb+:LegWidth] = legs_q;
        end
        WordLatLast: read_value = lat_last;
        WordLatMax: read_value = lat_max;
        WordIrqStatus: read_value[IrqBits-1:0] = irq_status_q;
        WordIrqEnable: read_value[IrqBits-1:0] = irq_enable_q;
        default: read_value = '0;
      endcase
    end
  end

  assign prdata = (access && !write_q && !error_q) ? read_value : '0;

  // byte lanes within a word are ignored
  logic unused;
  assign unused = ^paddr[1:0];

endmodule
