interface sar_bpd_cfg_if;
  import sar_bpd_pkg::*;

  // decoding parameters taken at the start of a window, and the live controls
  logic                            take;
  logic signed [   PriorWidth-1:0] prior_data;
  logic signed [   PriorWidth-1:0] prior_meas;
  logic        [   AlphaWidth-1:0] alpha;
  logic signed [StrengthWidth-1:0] strength0;
  logic signed [StrengthWidth-1:0] strength   [  Strengths];
  logic        [    IterWidth-1:0] t0;
  logic        [    IterWidth-1:0] t;
  logic        [     LegWidth-1:0] legs;
  logic        [  BudgetWidth-1:0] budget;
  logic        [   DataQubits-1:0] obs_mask   [Observables];
  logic                            enable;

  modport csr(
      input take,
      output prior_data,
      output prior_meas,
      output alpha,
      output strength0,
      output strength,
      output t0,
      output t,
      output legs,
      output budget,
      output obs_mask,
      output enable
  );
  modport seq(input t0, input t, input legs, input budget, input enable, output take);
  modport check(input alpha);
  modport var_lane(input prior_data, input prior_meas, input strength0, input strength);
  modport commit(input obs_mask);
endinterface
