module sar_uf_formal
  import sar_pkg::*;
#(
    parameter int unsigned VERTICES = 8,
    parameter int unsigned LANES = 2,
    parameter int unsigned BANKS = 2,
    parameter int unsigned LANE_CONTEXTS = 1,
    parameter int unsigned BUFFER_DEPTH = 4,
    parameter int unsigned URGENT_FREE = 2,
    parameter int unsigned TAGS = 2,
    parameter int unsigned UNITE_BOUND = 18,
    parameter int unsigned ABORT_IDLE = 16,
    parameter bit LIFECYCLE = 1'b1,
    // cover tasks only: 1 leads to the peel phase and 2 to an abort in growth (see the guidance
    // below)
    parameter int unsigned GUIDE = 0,
    localparam int unsigned PickWidth = $clog2(VERTICES + 1),
    localparam int unsigned PickTagWidth = (TAGS > 1) ? $clog2(TAGS) : 1
) (
    input logic clk,

    // free choices of the clients and the sequencer
    input logic [LANES-1:0] pick_valid,
    input logic [LANES-1:0][2:0] pick_op,
    input logic [LANES-1:0][PickWidth-1:0] pick_a,
    input logic [LANES-1:0][PickWidth-1:0] pick_b,
    input logic [LANES-1:0][PickTagWidth-1:0] pick_tag,
    input logic [LANES-1:0][1:0] pick_peel,
    input logic pick_advance,
    input logic pick_abort
);

  localparam int unsigned Boundary = VERTICES;
  localparam int unsigned DrainWidth = $clog2(ABORT_IDLE + 2);

  typedef enum logic [2:0] {
    WIN_IDLE   = 3'd0,
    WIN_SEED   = 3'd1,
    WIN_GROW   = 3'd2,
    WIN_PEEL   = 3'd3,
    WIN_COMMIT = 3'd4,
    WIN_CLEAR  = 3'd5,
    WIN_DRAIN  = 3'd6,
    WIN_FLUSH  = 3'd7
  } window_e;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  window_e window_q;
  phase_e drain_phase_q;
  logic abort_q;
  logic [DrainWidth-1:0] drain_count_q;
  logic quiet;

  logic [LANES-1:0] held_q;
  logic [LANES-1:0][2:0] held_op_q;
  logic [LANES-1:0][PickWidth-1:0] held_a_q;
  logic [LANES-1:0][PickWidth-1:0] held_b_q;
  logic [LANES-1:0][PickTagWidth-1:0] held_tag_q;
  logic [LANES-1:0][1:0] held_peel_q;
  logic [VERTICES-1:0] seeded_q;

  logic [TAGS-1:0] tag_open[LANES];
  logic response_stray;
  logic unite_late;
  logic grow_side;
  logic peel_side;
  logic [LANES-1:0] taken;
  logic abort_seen_q;
  logic response_after_abort;

  sar_ctrl_if ctrl ();
  sar_uf_if #(.LANES(LANES)) grow ();
  sar_uf_if #(.LANES(LANES)) peel ();

  sar_uf #(
      .RECORDS(VERTICES),
      .BOUNDARY(Boundary),
      .LANES(LANES),
      .BANKS(BANKS),
      .LANE_CONTEXTS(LANE_CONTEXTS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .URGENT_FREE(URGENT_FREE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.uf),
      .grow_lanes(grow.server),
      .peel_lanes(peel.server)
  );

  sar_uf_props #(
      .VERTICES(VERTICES),
      .BOUNDARY(Boundary),
      .LANES(LANES),
      .TAGS(TAGS),
      .UNITE_BOUND(UNITE_BOUND),
      .CONTEXTS(LANES * LANE_CONTEXTS),
      .BUFFER_DEPTH(BUFFER_DEPTH)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .abort(ctrl.abort),
      .clear(ctrl.clear),
      .grow_req_valid(grow.req_valid),
      .grow_req_ready(grow.req_ready),
      .grow_req_op(grow.req_op),
      .grow_req_a(grow.req_a),
      .grow_req_b(grow.req_b),
      .grow_req_tag(grow.req_tag),
      .grow_req_peel(grow.req_peel),
      .grow_rsp_valid(grow.rsp_valid),
      .grow_rsp_tag(grow.rsp_tag),
      .grow_rsp(grow.rsp),
      .peel_req_valid(peel.req_valid),
      .peel_req_ready(peel.req_ready),
      .peel_req_op(peel.req_op),
      .peel_req_a(peel.req_a),
      .peel_req_b(peel.req_b),
      .peel_req_tag(peel.req_tag),
      .peel_req_peel(peel.req_peel),
      .peel_rsp_valid(peel.rsp_valid),
      .peel_rsp_tag(peel.rsp_tag),
      .peel_rsp(peel.rsp),
      .context_ready(u_dut.context_ready),
      .context_op(u_dut.op_q),
      .context_boundary(u_dut.boundary_q),
      .commit_select(u_dut.commit_select),
      .slot_start(u_dut.slot_start),
      .slot_done(u_dut.slot_done),
      .slot_result_valid(u_dut.slot_result_valid),
      .slot_vertex(u_dut.slot_vertex),
      .slot_held(u_dut.slot_held),
      .commit_update(u_dut.update),
      .buffer_valid(u_dut.buffer_valid),
      .buffer_vertex(u_dut.buffer_vertex),
      .write_valid(u_dut.write_valid),
      .write_pair(u_dut.write_pair),
      .write_a_hit(u_dut.u_buffer.hit_a),
      .write_b_hit(u_dut.u_buffer.hit_b),
      .tag_open(tag_open),
      .response_stray(response_stray),
      .unite_late(unite_late)
  );

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // window sequence as the sequencer drives it, with free timing
  assign grow_side = window_q == WIN_SEED || window_q == WIN_GROW;
  assign peel_side = window_q == WIN_PEEL;

  always_comb begin
    quiet = !(|pick_valid) && ctrl.uf_idle;
    for (int l = 0; l < LANES; l++) begin
      quiet = quiet && !(|tag_open[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q <= WIN_IDLE;
      drain_phase_q <= PHASE_IDLE;
      abort_q <= 1'b0;
      drain_count_q <= '0;
    end else begin
      abort_q <= 1'b0;
      case (window_q)
        WIN_IDLE: begin
          if (!LIFECYCLE) begin
            window_q <= WIN_GROW;
          end else if (pick_advance) begin
            window_q <= WIN_SEED;
          end
        end
        WIN_SEED, WIN_GROW, WIN_PEEL: begin
          if (!LIFECYCLE) begin
            window_q <= window_q;
          end else if (pick_abort) begin
            window_q <= WIN_DRAIN;
            drain_phase_q <= ctrl.phase;
            abort_q <= 1'b1;
            drain_count_q <= '0;
          end else if (pick_advance && quiet) begin
            window_q <= (window_q == WIN_SEED) ? WIN_GROW :
                (window_q == WIN_GROW) ? WIN_PEEL : WIN_COMMIT;
          end
        end
        WIN_COMMIT: begin
          if (pick_advance) begin
            window_q <= WIN_CLEAR;
          end
        end
        WIN_DRAIN: begin
          if (32'(drain_count_q) <= ABORT_IDLE) begin
            drain_count_q <= drain_count_q + 1'b1;
          end
          if (!abort_q && ctrl.uf_idle) begin
            window_q <= WIN_FLUSH;
          end
        end
        default: window_q <= WIN_IDLE;
      endcase
    end
  end

  always_comb begin
    case (window_q)
      WIN_SEED: ctrl.phase = PHASE_SEED;
      WIN_GROW: ctrl.phase = PHASE_GROW;
      WIN_PEEL: ctrl.phase = PHASE_PEEL;
      WIN_COMMIT: ctrl.phase = PHASE_COMMIT;
      WIN_CLEAR, WIN_FLUSH: ctrl.phase = PHASE_CLEAR;
      WIN_DRAIN: ctrl.phase = drain_phase_q;
      default: ctrl.phase = PHASE_IDLE;
    endcase
  end

  assign ctrl.abort = abort_q;
  assign ctrl.clear = window_q == WIN_CLEAR || window_q == WIN_FLUSH;

  // lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign grow.req_valid[l] = pick_valid[l] && grow_side;
    assign grow.req_op[l] = uf_op_e'(pick_op[l]);
    assign grow.req_a[l] = vertex_t'(pick_a[l]);
    assign grow.req_b[l] = vertex_t'(pick_b[l]);
    assign grow.req_tag[l] = tag_t'(pick_tag[l]);
    assign grow.req_peel[l] = pick_peel[l];
    assign peel.req_valid[l] = pick_valid[l] && peel_side;
    assign peel.req_op[l] = uf_op_e'(pick_op[l]);
    assign peel.req_a[l] = vertex_t'(pick_a[l]);
    assign peel.req_b[l] = vertex_t'(pick_b[l]);
    assign peel.req_tag[l] = tag_t'(pick_tag[l]);
    assign peel.req_peel[l] = pick_peel[l];
    assign taken[l] = (grow.req_valid[l] && grow.req_ready[l]) ||
        (peel.req_valid[l] && peel.req_ready[l]);
  end

  // a request waits unchanged until it is taken, unless an abort withdraws it
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      held_q[l] <= rst_n && pick_valid[l] && (grow_side || peel_side) && !taken[l] &&
          !(LIFECYCLE && pick_abort);
      held_op_q[l] <= pick_op[l];
      held_a_q[l] <= pick_a[l];
      held_b_q[l] <= pick_b[l];
      held_tag_q[l] <= pick_tag[l];
      held_peel_q[l] <= pick_peel[l];
    end
  end

  // vertices seeded in this window
  always_ff @(posedge clk) begin
    if (!rst_n || window_q == WIN_IDLE) begin
      seeded_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (taken[l] && uf_op_e'(pick_op[l]) == UF_SEED && 32'(pick_a[l]) < VERTICES) begin
          seeded_q[pick_a[l]] <= 1'b1;
        end
      end
    end
  end

  // client contract
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (held_q[l]) begin
        assume (pick_valid[l] && pick_op[l] == held_op_q[l] && pick_a[l] == held_a_q[l] &&
                pick_b[l] == held_b_q[l] && pick_tag[l] == held_tag_q[l] &&
                pick_peel[l] == held_peel_q[l]);
      end
      if (pick_valid[l]) begin
        assume (grow_side || peel_side);
        assume (32'(pick_a[l]) < VERTICES);
        if (!held_q[l]) begin
          assume (!tag_open[l][pick_tag[l]]);
        end
        case (window_q)
          WIN_SEED: assume (pick_op[l] == UF_SEED || pick_op[l] == UF_FIND);
          WIN_GROW: assume (pick_op[l] == UF_UNITE || pick_op[l] == UF_FIND);
          default:
          assume (pick_op[l] == UF_FIND || pick_op[l] == UF_CLAIM || pick_op[l] == UF_PEEL);
        endcase
        if (pick_op[l] == UF_UNITE) begin
          assume (32'(pick_b[l]) < VERTICES || 32'(pick_b[l]) == Boundary);
        end else begin
          assume (pick_b[l] == '0);
        end
        if (pick_op[l] != UF_PEEL) begin
          assume (pick_peel[l] == '0);
        end
        // a defect is seeded once, as a single unclustered vertex
        if (pick_op[l] == UF_SEED) begin
          assume (held_q[l] || !seeded_q[pick_a[l]]);
          for (int m = 0; m < l; m++) begin
            assume (!(pick_valid[m] && pick_op[m] == UF_SEED && pick_a[m] == pick_a[l]));
          end
        end
      end
    end
  end

  // Guidance narrows the stimulus of a cover task to one path through the window, so that the
  // search stays short. A cover reached under it is reached by the contract above as well.
  // Both paths have no requests in SEED and only unites in GROW. Path 1 has no aborts, unites
  // on lane 0 alone, and in PEEL claims and peel updates on lane 0 and finds on lane 1. Path 2
  // leaves growth only by an abort.
  always_comb begin
    if (rst_n && GUIDE != 0) begin
      for (int l = 0; l < LANES; l++) begin
        if (window_q == WIN_SEED) begin
          assume (!pick_valid[l]);
        end
        if (window_q == WIN_GROW && pick_valid[l]) begin
          assume (pick_op[l] == UF_UNITE);
          assume (GUIDE != 1 || l == 0);
        end
        if (GUIDE == 1 && window_q == WIN_PEEL && pick_valid[l]) begin
          assume (l == 0 ? pick_op[l] != UF_FIND : pick_op[l] == UF_FIND);
        end
      end
      if (GUIDE == 1) begin
        assume (!pick_abort);
      end
      if (GUIDE == 2) begin
        assume (!pick_abort || window_q == WIN_GROW);
        assume (!pick_advance || window_q != WIN_GROW);
      end
    end
  end

  // no response in the cycle after an abort
  always_ff @(posedge clk) begin
    abort_seen_q <= rst_n && ctrl.abort;
  end

  assign response_after_abort = abort_seen_q && (|grow.rsp_valid || |peel.rsp_valid);

  always_comb begin
    if (rst_n) begin
      f_response_open : assert (!response_stray);
      f_unite_bound : assert (!unite_late);
      f_abort_idle :
      assert (!(window_q == WIN_DRAIN && 32'(drain_count_q) >= ABORT_IDLE && !ctrl.uf_idle));
      f_no_response_after_abort : assert (!response_after_abort);
    end
  end

  // d: growth ends by an abort while a compression write is queued
  logic [BANKS-1:0] compress_queued;

  for (genvar k = 0; k < BANKS; k++) begin : g_queue
    assign compress_queued[k] = u_dut.g_bank[k].u_bank.queue_count_q != '0;
  end

  always_comb begin
    if (rst_n) begin
      c_queued_at_growth_end : cover (ctrl.abort && ctrl.phase == PHASE_GROW && |compress_queued);
    end
  end

  // merged clusters and roots above a's parent are within the depth
  for (genvar l = 0; l < LANES; l++) begin : g_cover
    always_comb begin
      if (rst_n) begin
        c_cluster_of_three : cover (grow.rsp_valid[l] && grow.rsp[l].new_rec.size == size_t'(3));
        c_two_hops : cover (grow.rsp_valid[l] && grow.rsp[l].root_a != grow.rsp[l].self_a.parent);
      end
    end
  end
endmodule
