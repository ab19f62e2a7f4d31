module sar_bpd_csr_chk
  import sar_bpd_pkg::*;
#(
    localparam int unsigned Counters = 6,
    localparam int unsigned IrqBits  = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [            31:0] prdata,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    irq,

    input logic take,
    input logic clear,
    input logic pending,

    input logic        [  BudgetWidth-1:0] budget,
    input logic signed [   PriorWidth-1:0] prior_data,
    input logic signed [   PriorWidth-1:0] prior_meas,
    input logic        [   AlphaWidth-1:0] alpha,
    input logic signed [StrengthWidth-1:0] strength0,
    input logic signed [StrengthWidth-1:0] strength         [  Strengths],
    input logic        [    IterWidth-1:0] t0,
    input logic        [    IterWidth-1:0] t,
    input logic        [     LegWidth-1:0] legs,
    input logic        [   DataQubits-1:0] obs_mask         [Observables],
    input logic        [  BudgetWidth-1:0] budget_active,
    input logic signed [   PriorWidth-1:0] prior_data_active,
    input logic signed [   PriorWidth-1:0] prior_meas_active,
    input logic        [   AlphaWidth-1:0] alpha_active,
    input logic signed [StrengthWidth-1:0] strength0_active,
    input logic signed [StrengthWidth-1:0] strength_active  [  Strengths],
    input logic        [    IterWidth-1:0] t0_active,
    input logic        [    IterWidth-1:0] t_active,
    input logic        [     LegWidth-1:0] legs_active,
    input logic        [   DataQubits-1:0] obs_mask_active  [Observables],

    input logic [     IrqBits-1:0] irq_enable,
    input logic [     IrqBits-1:0] irq_status,
    input logic [     IrqBits-1:0] irq_set,
    input logic [    Counters-1:0] count_inc,
    input logic [CounterWidth-1:0] count        [Counters],
    input logic [    HistBins-1:0] hist_iter_inc,
    input logic [CounterWidth-1:0] hist_iter    [HistBins],
    input logic [    HistBins-1:0] hist_lat_inc,
    input logic [CounterWidth-1:0] hist_lat     [HistBins],
    input logic [  StampWidth-1:0] lat_last,
    input logic [  StampWidth-1:0] lat_max
);

  localparam int unsigned AllCounters = Counters + 2 * HistBins;

  default clocking @(posedge clk);
  endclocking

  // Attempts start from the second edge after reset, because at the edge that releases rst_n the
  // sampled values still belong to reset.
  logic released_q;

  always_ff @(posedge clk) begin
    released_q <= rst_n;
  end

  default disable iff (!rst_n || !released_q);

  logic setup;
  logic access;
  logic [ApbAddrWidth-1:0] offset;
  logic mapped;
  logic read_only;
  logic parameter_offset;
  logic parameter_write;

  assign setup  = psel && !penable;
  assign access = psel && penable;
  assign offset = {paddr[ApbAddrWidth-1:2], 2'b00};

  // register map, from the interface's table
  always_comb begin
    read_only = offset == RegId || offset == RegStatus ||
        (offset >= RegCntWindows && offset <= RegLatMax) ||
        (offset >= RegHistIter && offset < RegObsMask);
    parameter_offset = (offset >= RegBudget && offset < RegCntWindows) ||
        (offset >= RegObsMask &&
         offset < RegObsMask + ApbAddrWidth'(Observables * ObsMaskStride) &&
         offset[4:0] < 5'(4 * MaskWords));
    mapped = read_only || parameter_offset || offset == RegCtrl ||
        offset == RegIrqStatus || offset == RegIrqEnable;
  end

  assign parameter_write = access && pwrite && parameter_offset && pstrb != '0;

  // requester side
  a_enable_with_select :
  assert property (penable |-> psel)
  else $error("penable without psel");

  a_setup_then_access :
  assert property (setup |=> access && $stable({pwrite, paddr, pwdata, pstrb}))
  else $error("setup phase not followed by its access phase");

  a_access_after_setup :
  assert property (access |-> $past(setup))
  else $error("access phase without its setup phase");

  // completer side
  a_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready && !pslverr && !irq)
  else $error("pready, pslverr or irq high in reset");

  a_ready :
  assert property (pready == access)
  else $error("pready %b outside its access phase or with a wait state", pready);

  a_error_in_access :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  a_error_map :
  assert property (access |-> pslverr == (!mapped || (pwrite && read_only)))
  else $error("pslverr %b at %h, write %b", pslverr, paddr, pwrite);

  a_error_reads_zero :
  assert property (pslverr || !pready |-> prdata == '0)
  else $error("prdata %h without a completed read", prdata);

  a_id :
  assert property (access && !pwrite && offset == RegId |-> prdata == IdValue)
  else $error("ID reads %h", prdata);

  // every decoding parameter in one vector, shadow and active
  localparam int unsigned ParameterBits = BudgetWidth + 2 * PriorWidth + AlphaWidth +
      StrengthWidth + 2 * IterWidth + LegWidth + Strengths * StrengthWidth +
      Observables * DataQubits;

  logic [ParameterBits-1:0] shadow_all;
  logic [ParameterBits-1:0] active_all;

  always_comb begin
    shadow_all = ParameterBits'({budget, prior_data, prior_meas, alpha, strength0, t0, t, legs});
    active_all = ParameterBits'({
      budget_active,
      prior_data_active,
      prior_meas_active,
      alpha_active,
      strength0_active,
      t0_active,
      t_active,
      legs_active
    });
    for (int unsigned i = 0; i < Strengths; i++) begin
      shadow_all = (shadow_all << StrengthWidth) | ParameterBits'(unsigned'(strength[i]));
      active_all = (active_all << StrengthWidth) | ParameterBits'(unsigned'(strength_active[i]));
    end
    for (int unsigned j = 0; j < Observables; j++) begin
      shadow_all = (shadow_all << DataQubits) | ParameterBits'(obs_mask[j]);
      active_all = (active_all << DataQubits) | ParameterBits'(obs_mask_active[j]);
    end
  end

  // shadow registers change only by writes and keep their minimums
  a_shadow_hold :
  assert property (!(access && pwrite) |=> $stable(shadow_all))
  else $error("shadow register changed without a write");

  a_shadow_minimum :
  assert property (budget >= BudgetWidth'(BudgetMin) && t0 != '0 && t != '0 && legs != '0)
  else $error("shadow below its minimum: budget %0d, T0 %0d, T %0d, LEGS %0d", budget, t0, t, legs);

  // active copies take the shadow values at the end of the start cycle and hold otherwise
  a_take :
  assert property (take |=> active_all == $past(shadow_all))
  else $error("active parameters differ from the shadow values at the start");

  a_active_hold :
  assert property (!take |=> $stable(active_all))
  else $error("active parameter changed outside a start");

  a_pending_set :
  assert property (parameter_write && !pslverr |=> pending)
  else $error("PENDING not set by a parameter write");

  a_pending_clear :
  assert property (take && !parameter_write |=> !pending)
  else $error("PENDING not cleared by a start");

  a_pending_rise :
  assert property ($rose(pending) |-> $past(parameter_write))
  else $error("PENDING set without a parameter write");

  // interrupt
  a_irq :
  assert property (disable iff (1'b0) irq == (rst_n && (irq_status & irq_enable) != '0))
  else $error("irq %b with status %b and enable %b", irq, irq_status, irq_enable);

  for (genvar b = 0; b < IrqBits; b++) begin : g_irq
    a_status_set :
    assert property (irq_set[b] |=> irq_status[b])
    else $error("IRQ_STATUS bit %0d not set", b);

    a_status_rise :
    assert property ($rose(irq_status[b]) |-> $past(irq_set[b]))
    else $error("IRQ_STATUS bit %0d set without its event", b);
  end

  // Counters count up by their increments and saturate, and only CLEAR brings them down. Past
  // values are kept in registers of their own, because Verilator mixes up $past of a signal local
  // to a generate block with the same signal of another iteration.
  logic [CounterWidth-1:0] all_count[AllCounters];
  logic [ AllCounters-1:0] all_inc;

  always_comb begin
    for (int unsigned i = 0; i < Counters; i++) begin
      all_count[i] = count[i];
      all_inc[i]   = count_inc[i];
    end
    for (int unsigned b = 0; b < HistBins; b++) begin
      all_count[Counters+b] = hist_iter[b];
      all_inc[Counters+b] = hist_iter_inc[b];
      all_count[Counters+HistBins+b] = hist_lat[b];
      all_inc[Counters+HistBins+b] = hist_lat_inc[b];
    end
  end

  a_one_bin :
  assert property ($onehot0(hist_iter_inc) && $onehot0(hist_lat_inc))
  else $error("more than one histogram bin in one cycle");

  for (genvar i = 0; i < AllCounters; i++) begin : g_counter
    logic [CounterWidth-1:0] value;
    logic [CounterWidth-1:0] value_q;
    logic [CounterWidth-1:0] value_next_q;
    logic value_check_q;
    logic clear_q;

    assign value = all_count[i];

    always_ff @(posedge clk) begin
      value_check_q <= rst_n && !clear;
      clear_q <= rst_n && clear;
      value_q <= value;
      value_next_q <= (all_inc[i] && value != '1) ? value + 1'b1 : value;
    end

    a_counter_step :
    assert property (value_check_q |-> value == value_next_q)
    else $error("counter %0d is %h", i, value);

    a_counter_monotonic :
    assert property (value_check_q |-> value >= value_q)
    else $error("counter %0d decreased without a clear", i);

    a_counter_clear :
    assert property (clear_q |-> value == '0)
    else $error("counter %0d not cleared", i);
  end

  // latency registers
  a_lat_order :
  assert property (lat_max >= lat_last)
  else $error("LAT_MAX %0d below LAT_LAST %0d", lat_max, lat_last);

  a_lat_max_monotonic :
  assert property (!clear |=> lat_max >= $past(lat_max))
  else $error("LAT_MAX decreased without a clear");

  a_lat_clear :
  assert property (clear |=> lat_max == '0 && lat_last == '0)
  else $error("latency registers not cleared");

endmodule
