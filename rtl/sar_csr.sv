module sar_csr
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [            31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    sar_csr_if.csr csr
);

  localparam int unsigned WordWidth = ApbAddrWidth - 2;
  localparam int unsigned HistShiftLsb = 8;
  localparam int unsigned Events = 8;
  localparam int unsigned BinWidth = $clog2(HistBins);
  localparam logic [BudgetWidth-1:0] BudgetFloor = BudgetWidth'(BudgetMin);

  typedef logic [WordWidth-1:0] word_t;

  localparam word_t WordId = word_t'(RegId >> 2);
  localparam word_t WordCtrl = word_t'(RegCtrl >> 2);
  localparam word_t WordStatus = word_t'(RegStatus >> 2);
  localparam word_t WordBudget = word_t'(RegBudget >> 2);
  localparam word_t WordWeights = word_t'(RegWeights >> 2);
  localparam word_t WordActiveWeights = word_t'(RegActiveWeights >> 2);
  localparam word_t WordLatLast = word_t'(RegLatLast >> 2);
  localparam word_t WordLatMax = word_t'(RegLatMax >> 2);
  localparam word_t WordCounters = word_t'(RegCntRecords >> 2);
  localparam word_t WordHist = word_t'(RegHist >> 2);
  localparam word_t WordEnd = word_t'(RegHist >> 2) + word_t'(HistBins);

  // event counter order, as in the register map
  localparam int unsigned EventRecords = 0;
  localparam int unsigned EventBudget = 1;
  localparam int unsigned EventDefect = 2;
  localparam int unsigned EventEdge = 3;
  localparam int unsigned EventPeel = 4;
  localparam int unsigned EventSequence = 5;
  localparam int unsigned EventDropped = 6;
  localparam int unsigned EventSeqErr = 7;

  // setup-phase decode
  logic setup;
  word_t word;
  logic mapped;
  logic writable;
  word_t word_q;
  logic read_q;
  logic error_q;
  logic write_ctrl_q;
  logic write_budget_q;
  logic write_weights_q;
  logic clear_q;
  logic access;

  logic [3:0] hist_shift_q;
  logic [3:0] hist_shift_d;
  logic [BudgetWidth-1:0] budget_q;
  weight_table_t weights_q;
  logic budget_pending_q;
  logic weights_pending_q;
  logic [3:0] generation_q;

  logic [BudgetWidth-1:0] budget_merged;
  weight_table_t weights_merged;
  logic write_budget;
  logic write_weights;
  logic clear;

  logic [LatencyWidth-1:0] lat_last_q;
  logic [LatencyWidth-1:0] lat_max_q;
  logic bin_valid_q;
  logic [BinWidth-1:0] bin_q;
  logic [LatencyWidth-1:0] lat_shifted;
  logic [BinWidth-1:0] bin;

  logic [Events-1:0] event_inc;
  logic [CounterWidth-1:0] event_count[Events];
  logic [HistBins-1:0] hist_inc;
  logic [CounterWidth-1:0] hist_count[HistBins];

  logic [31:0] status;

  // apb
  assign setup = psel && !penable;
  assign word = paddr[ApbAddrWidth-1:2];
  assign mapped = word < WordEnd;
  assign writable = word == WordCtrl || word == WordBudget || word == WordWeights;

  // The access phase uses the decode of its setup phase, which APB holds stable, so paddr reaches
  // only these registers. They load in reset too, because an access phase in the first cycle
  // after reset has its setup phase in the last reset cycle.
  always_ff @(posedge clk) begin
    if (setup) begin
      word_q <= word;
      read_q <= !pwrite;
      error_q <= !mapped || (pwrite && !writable);
      write_ctrl_q <= pwrite && word == WordCtrl;
      write_budget_q <= pwrite && word == WordBudget;
      write_weights_q <= pwrite && word == WordWeights;
      clear_q <= pwrite && word == WordCtrl && pstrb[0] && pwdata[0];
    end
  end

  assign access  = psel && penable && rst_n;

  assign pready  = rst_n;
  assign pslverr = access && error_q;

  // shadow registers; the budget floor applies after the strobes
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
    weights_merged = weights_q;
    for (int unsigned b = 0; b < 4; b++) begin
      if (pstrb[b]) begin
        weights_merged[8*b+:8] = pwdata[8*b+:8];
      end
    end
  end

  assign hist_shift_d = (access && write_ctrl_q && pstrb[1]) ? pwdata[HistShiftLsb+:4] :
      hist_shift_q;
  assign write_budget = access && write_budget_q && pstrb[BudgetWidth/8-1:0] != '0;
  assign write_weights = access && write_weights_q && pstrb != '0;
  assign clear = access && clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_shift_q <= '0;
      budget_q <= BudgetWidth'(BudgetReset);
      weights_q <= WeightsReset;
      budget_pending_q <= 1'b0;
      weights_pending_q <= 1'b0;
      generation_q <= '0;
    end else begin
      hist_shift_q <= hist_shift_d;
      if (write_budget) begin
        budget_q <= budget_merged;
      end
      if (write_weights) begin
        weights_q <= weights_merged;
      end
      budget_pending_q  <= write_budget || (budget_pending_q && !csr.apply);
      weights_pending_q <= write_weights || (weights_pending_q && !csr.apply);
      if (csr.apply && weights_pending_q) begin
        generation_q <= generation_q + 1'b1;
      end
    end
  end

  assign csr.shadow_weights = weights_q;
  assign csr.weights_pending = weights_pending_q;
  assign csr.shadow_budget = budget_q;
  assign csr.budget_pending = budget_pending_q;
  assign csr.generation = generation_q;

  // counters
  always_comb begin
    event_inc = '0;
    event_inc[EventRecords] = csr.rec_taken;
    event_inc[EventBudget] = csr.rec_taken && csr.rec_failed && csr.rec_cause == CAUSE_BUDGET;
    event_inc[EventDefect] = csr.rec_taken && csr.rec_failed && csr.rec_cause == CAUSE_DEFECT;
    event_inc[EventEdge] = csr.rec_taken && csr.rec_failed && csr.rec_cause == CAUSE_EDGE;
    event_inc[EventPeel] = csr.rec_taken && csr.rec_failed && csr.rec_cause == CAUSE_PEEL;
    event_inc[EventSequence] = csr.rec_taken && csr.rec_failed && csr.rec_cause == CAUSE_SEQUENCE;
    event_inc[EventDropped] = csr.dropped;
    event_inc[EventSeqErr] = csr.seq_err;
  end

  for (genvar i = 0; i < Events; i++) begin : g_event
    sar_csr_counter #(
        .WIDTH(CounterWidth)
    ) u_counter (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear),
        .increment(event_inc[i]),
        .value(event_count[i])
    );
  end

  // Latency samples come with the record handshake. The bin takes the shift written in that
  // cycle and is registered ahead of its counter.
  assign lat_shifted = csr.lat_value >> hist_shift_d;
  assign bin = (lat_shifted >= LatencyWidth'(HistBins)) ? BinWidth'(HistBins - 1) :
      lat_shifted[BinWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      lat_last_q <= '0;
      lat_max_q <= '0;
      bin_valid_q <= 1'b0;
      bin_q <= '0;
    end else begin
      bin_valid_q <= csr.lat_valid;
      if (csr.lat_valid) begin
        bin_q <= bin;
        lat_last_q <= csr.lat_value;
        if (csr.lat_value > lat_max_q) begin
          lat_max_q <= csr.lat_value;
        end
      end
    end
  end

  always_comb begin
    hist_inc = '0;
    hist_inc[bin_q] = bin_valid_q;
  end

  for (genvar i = 0; i < HistBins; i++) begin : g_hist
    sar_csr_counter #(
        .WIDTH(CounterWidth)
    ) u_counter (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear),
        .increment(hist_inc[i]),
        .value(hist_count[i])
    );
  end

  // read
  always_comb begin
    status = '0;
    status[0] = csr.resync;
    status[1] = csr.run_open;
    status[2] = csr.win_open;
    status[3] = csr.win_ready;
    status[4] = weights_pending_q;
    status[5] = budget_pending_q;
    status[11:8] = generation_q;
    status[13:12] = csr.slots_held;
    status[17:16] = csr.queued;
  end

  always_comb begin
    prdata = '0;
    if (access && read_q) begin
      if (word_q >= WordHist && word_q < WordEnd) begin
        prdata = hist_count[BinWidth'(word_q-WordHist)];
      end else if (word_q >= WordCounters && word_q < WordHist) begin
        prdata = event_count[3'(word_q-WordCounters)];
      end else begin
        case (word_q)
          WordId: prdata = IdValue;
          WordCtrl: prdata[HistShiftLsb+:4] = hist_shift_q;
          WordStatus: prdata = status;
          WordBudget: prdata = 32'(budget_q);
          WordWeights: prdata = weights_q;
          WordActiveWeights: prdata = csr.active_weights;
          WordLatLast: prdata = 32'(lat_last_q);
          WordLatMax: prdata = 32'(lat_max_q);
          default: prdata = '0;
        endcase
      end
    end
  end

  // byte lanes within a word and the protection type are ignored
  logic unused;
  assign unused = ^{pprot, paddr[1:0]};

endmodule
