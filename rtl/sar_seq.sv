module sar_seq
  import sar_pkg::*;
#(
    parameter int unsigned BUDGET_WIDTH  = BudgetWidth,
    parameter int unsigned BUDGET_RESET  = BudgetReset,
    parameter int unsigned ABORT_LATENCY = AbortLatency,
    parameter int unsigned LATENCY_WIDTH = LatencyWidth,
    parameter int unsigned STAMP_DEPTH   = StampDepth
) (
    input logic clk,
    input logic rst_n,

    sar_win_if.seq  win,
    sar_ctrl_if.seq ctrl,
    sar_csr_if.seq  csr
);

  localparam int unsigned StampCountWidth = $clog2(STAMP_DEPTH + 1);
  localparam logic [LATENCY_WIDTH-1:0] AgeMax = '1;

  typedef logic [BUDGET_WIDTH-1:0] budget_t;
  typedef logic [LATENCY_WIDTH-1:0] age_t;

  typedef enum logic [3:0] {
    ST_IDLE        = 4'd0,
    ST_SEED        = 4'd1,
    ST_GROW        = 4'd2,
    ST_PEEL        = 4'd3,
    ST_COMMIT      = 4'd4,
    ST_CLEAR       = 4'd5,
    ST_DRAIN       = 4'd6,
    ST_FLUSH       = 4'd7,
    ST_WAIT        = 4'd8,
    ST_FAIL_COMMIT = 4'd9,
    ST_FAIL_END    = 4'd10
  } state_e;

  state_e                             state_q;
  phase_e                             drain_phase_q;
  logic                               closing_q;
  cause_e                             cause_q;
  logic                               done_seen_q;

  logic                               open_q;
  logic                               grow_start_q;
  logic                               peel_start_q;
  logic                               abort_q;
  logic                               commit_req_q;

  // record fields
  logic                               rec_failed_q;
  cause_e                             rec_cause_q;
  logic                               rec_final_q;
  logic                               rec_last_q;
  logic                               rec_timed_q;
  logic         [                4:0] rec_rounds_q;
  round_index_t                       rec_first_round_q;

  // budget
  budget_t                            active_budget_q;
  budget_t                            limit_q;
  budget_t                            elapsed_q;
  logic                               started_q;
  budget_t                            budget_next;
  logic                               counting;
  logic                               expired;

  logic                               engine_state;
  logic                               fail_any;
  cause_e                             fail_cause;
  logic                               all_idle;

  // last-round ages, oldest first
  age_t                               stamp_age_q       [STAMP_DEPTH];
  logic         [StampCountWidth-1:0] stamp_count_q;
  age_t                               stamp_next        [STAMP_DEPTH];
  age_t                               stamp_shifted     [STAMP_DEPTH];
  logic         [StampCountWidth-1:0] stamp_source      [STAMP_DEPTH];
  logic                               stamp_push;
  logic                               stamp_pop;
  logic                               stamp_ready;
  logic                               taken_q;
  logic                               lat_valid;

  assign engine_state = state_q == ST_SEED || state_q == ST_GROW || state_q == ST_PEEL;

  assign all_idle = ctrl.seed_idle && ctrl.grow_idle && ctrl.uf_idle && ctrl.graph_idle &&
      ctrl.peel_idle;

  // failure causes in the order of the specification
  always_comb begin
    fail_any   = 1'b1;
    fail_cause = CAUSE_NONE;
    if (ctrl.fail_defect) begin
      fail_cause = CAUSE_DEFECT;
    end else if (ctrl.fail_edge) begin
      fail_cause = CAUSE_EDGE;
    end else if (ctrl.fail_peel) begin
      fail_cause = CAUSE_PEEL;
    end else if (expired) begin
      fail_cause = CAUSE_BUDGET;
    end else begin
      fail_any = 1'b0;
    end
  end

  // Budget from the later of ready and opening. The opening cycle never expires a window,
  // because the window's limit is written at the end of that cycle.
  assign counting = engine_state && !closing_q && win.win_ready;
  assign expired = counting && !open_q && (started_q ? elapsed_q : '0) >= limit_q;
  assign budget_next = csr.budget_pending ? csr.shadow_budget[BUDGET_WIDTH-1:0] : active_budget_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_budget_q <= budget_t'(BUDGET_RESET);
      limit_q <= budget_t'(BUDGET_RESET - ABORT_LATENCY);
    end else if (open_q) begin
      active_budget_q <= budget_next;
      limit_q <= budget_next - budget_t'(ABORT_LATENCY);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == ST_IDLE) begin
      started_q <= 1'b0;
      elapsed_q <= '0;
    end else if (counting) begin
      started_q <= 1'b1;
      elapsed_q <= started_q ? elapsed_q + 1'b1 : budget_t'(1);
    end
  end

  // window sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      drain_phase_q <= PHASE_IDLE;
      closing_q <= 1'b0;
      cause_q <= CAUSE_NONE;
      done_seen_q <= 1'b0;
      open_q <= 1'b0;
      grow_start_q <= 1'b0;
      peel_start_q <= 1'b0;
      abort_q <= 1'b0;
      commit_req_q <= 1'b0;
      rec_failed_q <= 1'b0;
      rec_cause_q <= CAUSE_NONE;
      rec_final_q <= 1'b0;
      rec_last_q <= 1'b0;
      rec_timed_q <= 1'b0;
      rec_rounds_q <= '0;
      rec_first_round_q <= '0;
    end else begin
      open_q <= 1'b0;
      grow_start_q <= 1'b0;
      peel_start_q <= 1'b0;
      abort_q <= 1'b0;
      commit_req_q <= 1'b0;

      case (state_q)
        ST_IDLE: begin
          if (win.open_req && ctrl.queue_count < 2'(QueueDepth)) begin
            state_q <= ST_SEED;
            open_q <= 1'b1;
            closing_q <= win.open_closing;
            cause_q <= CAUSE_NONE;
            done_seen_q <= 1'b0;
          end
        end

        ST_SEED, ST_GROW, ST_PEEL: begin
          if (closing_q) begin
            state_q <= ST_FAIL_COMMIT;
            cause_q <= CAUSE_SEQUENCE;
          end else if (win.seq_close || fail_any) begin
            state_q <= ST_DRAIN;
            drain_phase_q <= ctrl.phase;
            abort_q <= 1'b1;
            closing_q <= win.seq_close;
            cause_q <= win.seq_close ? CAUSE_SEQUENCE : fail_cause;
          end else if (state_q == ST_SEED) begin
            if (!open_q && win.win_ready && ctrl.extract_done && ctrl.seed_idle &&
                ctrl.uf_idle && ctrl.graph_idle) begin
              state_q <= ST_GROW;
              grow_start_q <= 1'b1;
              done_seen_q <= 1'b0;
            end
          end else if (state_q == ST_GROW) begin
            if (ctrl.grow_done) begin
              done_seen_q <= 1'b1;
            end
            if ((done_seen_q || ctrl.grow_done) && ctrl.grow_idle && ctrl.uf_idle &&
                ctrl.graph_idle) begin
              state_q <= ST_PEEL;
              peel_start_q <= 1'b1;
              done_seen_q <= 1'b0;
            end
          end else begin
            if (ctrl.peel_done) begin
              done_seen_q <= 1'b1;
            end
            if ((done_seen_q || ctrl.peel_done) && ctrl.peel_idle && ctrl.uf_idle &&
                ctrl.graph_idle) begin
              state_q <= ST_COMMIT;
              commit_req_q <= 1'b1;
              done_seen_q <= 1'b0;
              rec_failed_q <= 1'b0;
              rec_cause_q <= CAUSE_NONE;
              rec_final_q <= win.win_final;
              rec_last_q <= win.win_final;
              rec_timed_q <= 1'b1;
              rec_rounds_q <= win.win_rounds;
              rec_first_round_q <= win.first_round;
            end
          end
        end

        ST_COMMIT: begin
          if (ctrl.commit_done) begin
            state_q <= ST_CLEAR;
          end
        end

        ST_CLEAR: begin
          state_q <= ST_IDLE;
        end

        // the cycle of the abort pulse is skipped, because idle may still show the work before it
        ST_DRAIN: begin
          if (win.seq_close) begin
            closing_q <= 1'b1;
            cause_q   <= CAUSE_SEQUENCE;
          end
          if (!abort_q && all_idle) begin
            state_q <= ST_FLUSH;
          end
        end

        ST_FLUSH: begin
          if (win.seq_close) begin
            closing_q <= 1'b1;
            cause_q   <= CAUSE_SEQUENCE;
          end
          state_q <= (win.win_ready || win.seq_close) ? ST_FAIL_COMMIT : ST_WAIT;
        end

        ST_WAIT: begin
          if (win.seq_close) begin
            closing_q <= 1'b1;
            cause_q   <= CAUSE_SEQUENCE;
            state_q   <= ST_FAIL_COMMIT;
          end else if (win.win_ready) begin
            state_q <= ST_FAIL_COMMIT;
          end
        end

        ST_FAIL_COMMIT: begin
          if (!done_seen_q && !commit_req_q) begin
            commit_req_q <= 1'b1;
            done_seen_q <= 1'b1;
            rec_failed_q <= 1'b1;
            rec_cause_q <= cause_q;
            rec_final_q <= !closing_q && win.win_final;
            rec_last_q <= closing_q || win.win_final;
            rec_timed_q <= !closing_q;
            rec_rounds_q <= win.win_rounds;
            rec_first_round_q <= win.first_round;
          end
          if (ctrl.commit_done) begin
            state_q <= ST_FAIL_END;
            done_seen_q <= 1'b0;
          end
        end

        ST_FAIL_END: begin
          state_q <= ST_IDLE;
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // phase
  always_comb begin
    case (state_q)
      ST_SEED: ctrl.phase = PHASE_SEED;
      ST_GROW: ctrl.phase = PHASE_GROW;
      ST_PEEL: ctrl.phase = PHASE_PEEL;
      ST_COMMIT, ST_FAIL_COMMIT: ctrl.phase = PHASE_COMMIT;
      ST_CLEAR, ST_FLUSH: ctrl.phase = PHASE_CLEAR;
      ST_DRAIN: ctrl.phase = drain_phase_q;
      ST_WAIT: ctrl.phase = PHASE_WAIT;
      default: ctrl.phase = PHASE_IDLE;
    endcase
  end

  assign ctrl.open = open_q;
  assign ctrl.grow_start = grow_start_q;
  assign ctrl.peel_start = peel_start_q;
  assign ctrl.abort = abort_q;
  assign ctrl.clear = state_q == ST_CLEAR || state_q == ST_FLUSH;
  assign ctrl.commit_req = commit_req_q;
  assign ctrl.rec_failed = rec_failed_q;
  assign ctrl.rec_cause = rec_cause_q;
  assign ctrl.rec_final = rec_final_q;
  assign ctrl.rec_last = rec_last_q;
  assign ctrl.rec_timed = rec_timed_q;
  assign ctrl.rec_rounds = rec_rounds_q;
  assign ctrl.rec_first_round = rec_first_round_q;
  assign ctrl.rec_generation = csr.generation;

  assign win.win_end = state_q == ST_CLEAR || state_q == ST_FAIL_END;

  assign csr.apply = open_q;
  assign csr.win_open = state_q != ST_IDLE;
  assign csr.win_ready = state_q != ST_IDLE && win.win_ready;

  // The latency leaves in the cycle of the record handshake, read from the head stamp, and the
  // stamp is popped one cycle later from a register, so that m_axis_tready reaches no stamp.
  // Ages start at 2 because last_round_seen comes one cycle after the beat was taken.
  assign stamp_ready = stamp_count_q > StampCountWidth'(taken_q);
  assign lat_valid = csr.rec_taken && csr.rec_timed && stamp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= lat_valid;
    end
  end

  assign stamp_push = win.last_round_seen;
  assign stamp_pop  = taken_q;

  // a pop shifts every entry down by one, and a push lands behind the last kept entry
  always_comb begin
    for (int unsigned i = 0; i < STAMP_DEPTH; i++) begin
      stamp_source[i]  = StampCountWidth'(i) + StampCountWidth'(stamp_pop);
      stamp_shifted[i] = (32'(stamp_source[i]) < STAMP_DEPTH) ? stamp_age_q[stamp_source[i]] : '0;
      if (stamp_push && stamp_source[i] == stamp_count_q) begin
        stamp_next[i] = age_t'(2);
      end else begin
        stamp_next[i] = (stamp_shifted[i] == AgeMax) ? AgeMax : stamp_shifted[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_count_q <= '0;
      for (int unsigned i = 0; i < STAMP_DEPTH; i++) begin
        stamp_age_q[i] <= '0;
      end
    end else begin
      stamp_age_q   <= stamp_next;
      stamp_count_q <= stamp_count_q + StampCountWidth'(stamp_push) - StampCountWidth'(stamp_pop);
    end
  end

  assign csr.lat_valid = lat_valid;
  assign csr.lat_value = LatencyWidth'(taken_q ? stamp_age_q[1] : stamp_age_q[0]);

endmodule
