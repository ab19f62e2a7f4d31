module sar_bpd_commit
  import sar_bpd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sar_bpd_end_if.commit  window_end,
    sar_bpd_dec_if.commit  dec,
    sar_bpd_free_if.commit free,
    sar_bpd_cfg_if.commit  cfg,
    sar_bpd_evt_if.commit  evt,

    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [RecordWidth-1:0] m_axis_tdata,
    output logic                   m_axis_tlast
);

  localparam int unsigned CauseWidth = 2;
  localparam int unsigned HalfStamp = StampWidth / 2;

  typedef logic [RoundWidth-1:0] round_t;

  // end decode
  logic converged;
  logic closing;
  logic final_window;
  round_t rounds;

  // stage in the cycle after the end
  logic stage_valid_q;
  logic [DataQubits-1:0] stage_flip_q;
  logic [Lanes-1:0] stage_carry_q;
  logic [RoundIndexWidth-1:0] stage_first_q;
  round_t stage_rounds_q;
  cause_e stage_cause_q;
  logic stage_final_q;
  logic stage_closing_q;
  logic [LegWidth-1:0] stage_leg_q;
  logic [IterWidth-1:0] stage_iter_q;
  logic [GlobalIterWidth-1:0] stage_global_q;
  logic [StampWidth-1:0] stage_age_q;
  logic [StampWidth-1:0] load_age_q;
  logic [HalfStamp:0] age_low_q;
  logic [HalfStamp-1:0] now_high_q;
  logic [HalfStamp-1:0] stamp_high_q;

  // record register
  logic [Observables-1:0] observables;
  logic [RecordWidth-1:0] record_d;
  logic [RecordWidth-1:0] record_q;
  logic record_valid_q;
  logic record_closing_q;
  logic [GlobalIterWidth-1:0] record_global_q;
  logic [StampWidth-1:0] record_age_q;
  logic handshake;

  // end decode
  assign converged = window_end.cause == CauseNone;
  assign closing = window_end.window.closing;
  assign final_window = window_end.window.final_window && !closing;
  assign rounds = (final_window || closing) ? window_end.window.rounds : round_t'(CommitRounds);

  // decisions of the converging parity, taken in the end cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= window_end.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (window_end.valid) begin
      stage_flip_q <= converged ? dec.flip[window_end.parity] : '0;
      stage_carry_q <= (converged && !final_window) ? dec.carry[window_end.parity] : '0;
      stage_first_q <= window_end.window.first;
      stage_rounds_q <= rounds;
      stage_cause_q <= window_end.cause;
      stage_final_q <= final_window;
      stage_closing_q <= closing;
      stage_leg_q <= converged ? window_end.leg : '0;
      stage_iter_q <= converged ? window_end.iteration : '0;
      stage_global_q <= window_end.global_iteration;
    end
  end

  // The descriptor is held from the start, so the age is taken in every cycle, free of the end
  // decision, and split over two cycles at half width. stage_age_q lags now by two cycles, and
  // load_age_q, a cycle later, is moved on by four to the age of the cycle after it.
  always_ff @(posedge clk) begin
    age_low_q <= {1'b0, free.now[HalfStamp-1:0]} - {1'b0, window_end.window.stamp[HalfStamp-1:0]};
    now_high_q <= free.now[StampWidth-1:HalfStamp];
    stamp_high_q <= window_end.window.stamp[StampWidth-1:HalfStamp];
    stage_age_q <= {
      now_high_q - stamp_high_q - HalfStamp'(age_low_q[HalfStamp]), age_low_q[HalfStamp-1:0]
    };
    load_age_q <= stage_age_q + 32'd4;
  end

  // freed rounds and carry
  assign free.valid = stage_valid_q;
  assign free.count = stage_rounds_q;
  assign free.carry = stage_carry_q;

  // observables and record
  for (genvar j = 0; j < Observables; j++) begin : g_observable
    assign observables[j] = ^(stage_flip_q & cfg.obs_mask[j]);
  end

  always_comb begin
    record_d = '0;
    record_d[DataQubits-1:0] = stage_flip_q;
    record_d[RecObsLsb+:Observables] = observables;
    record_d[RecFirstLsb+:RoundIndexWidth] = stage_first_q;
    record_d[RecRoundsLsb+:RoundWidth] = stage_rounds_q;
    record_d[RecFailedBit] = stage_cause_q != CauseNone;
    record_d[RecFinalBit] = stage_final_q;
    record_d[RecLastBit] = stage_final_q || stage_closing_q;
    record_d[RecCauseLsb+:CauseWidth] = stage_cause_q;
    record_d[RecLegLsb+:LegWidth] = stage_leg_q;
    record_d[RecIterLsb+:IterWidth] = stage_iter_q;
  end

  assign handshake = m_axis_tvalid && m_axis_tready;

  // A window starts only after the previous record was taken, so a new record never meets a
  // full register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else if (stage_valid_q) begin
      record_valid_q <= 1'b1;
    end else if (handshake) begin
      record_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q) begin
      record_q <= record_d;
      record_closing_q <= stage_closing_q;
      record_global_q <= stage_global_q;
    end
  end

  // The latency is kept as a running age, so the handshake only copies it. The age loaded in
  // the cycle after the end is valid with the record. The budget keeps the window's descriptor
  // for more than the three cycles that load_age_q looks back, and a closing record has no
  // latency.
  always_ff @(posedge clk) begin
    if (stage_valid_q) begin
      record_age_q <= load_age_q;
    end else begin
      record_age_q <= record_age_q + 1'b1;
    end
  end

  assign m_axis_tvalid = record_valid_q && rst_n;
  assign m_axis_tdata = record_q;
  // the record register has no reset, so tlast follows tvalid to stay known
  assign m_axis_tlast = m_axis_tvalid && record_q[RecLastBit];

  assign window_end.record_full = record_valid_q;

  // events
  assign evt.record_waiting = m_axis_tvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.record <= 1'b0;
      evt.record_closing <= 1'b0;
      evt.record_cause <= CauseNone;
      evt.record_iteration <= '0;
      evt.record_latency <= '0;
    end else begin
      evt.record <= handshake;
      if (handshake) begin
        evt.record_closing <= record_closing_q;
        evt.record_cause <= cause_e'(record_q[RecCauseLsb+:CauseWidth]);
        evt.record_iteration <= record_global_q;
        evt.record_latency <= record_age_q;
      end
    end
  end

endmodule
