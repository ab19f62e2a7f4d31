// sar_ingest with its interfaces brought out as plain ports
module sar_ingest_ports
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [BeatWidth-1:0] s_axis_tdata,

    output logic open_req,
    output logic open_closing,
    output round_index_t first_round,
    output logic last_round_seen,
    output logic win_ready,
    output logic win_final,
    output logic [4:0] win_rounds,
    output logic seq_close,
    input logic win_end,

    input  phase_e phase,
    input  logic   open,
    input  logic   abort,
    input  logic   clear,
    output logic   top_open,
    output round_t last_round,
    output logic   extract_done,
    output logic   fail_defect,

    output logic   defect_valid,
    output coord_t defect_vertex,
    input  logic   defect_ready,

    output logic [DefectCountWidth-1:0] seed_count,
    input logic seed_req,
    input logic [DefectCountWidth-2:0] seed_index,
    output coord_t seed_rdata,

    input logic carry_valid,
    input check_mask_t carry_mask,

    output logic resync,
    output logic run_open,
    output logic [1:0] slots_held,
    output logic dropped,
    output logic seq_err
);

  logic reset_n;

  // a sequential proof starts in reset
`ifdef RESET_FIRST
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign reset_n = rst_n && started_q;
`else
  assign reset_n = rst_n;
`endif

  sar_win_if win ();
  sar_ctrl_if ctrl ();
  sar_defect_if defects ();
  sar_seedrd_if seeds ();
  sar_carry_if carry ();
  sar_csr_if csr ();

  assign open_req = win.open_req;
  assign open_closing = win.open_closing;
  assign first_round = win.first_round;
  assign last_round_seen = win.last_round_seen;
  assign win_ready = win.win_ready;
  assign win_final = win.win_final;
  assign win_rounds = win.win_rounds;
  assign seq_close = win.seq_close;
  assign win.win_end = win_end;

  assign ctrl.phase = phase;
  assign ctrl.open = open;
  assign ctrl.abort = abort;
  assign ctrl.clear = clear;
  assign top_open = ctrl.top_open;
  assign last_round = ctrl.last_round;
  assign extract_done = ctrl.extract_done;
  assign fail_defect = ctrl.fail_defect;

  assign defect_valid = defects.valid;
  assign defect_vertex = defects.vertex;
  assign defects.ready = defect_ready;

  assign seed_count = seeds.count;
  assign seeds.req = seed_req;
  assign seeds.index = seed_index;
  assign seed_rdata = seeds.rdata;

  assign carry.valid = carry_valid;
  assign carry.mask = carry_mask;

  assign resync = csr.resync;
  assign run_open = csr.run_open;
  assign slots_held = csr.slots_held;
  assign dropped = csr.dropped;
  assign seq_err = csr.seq_err;

  sar_ingest u_ingest (
      .clk(clk),
      .rst_n(reset_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .win(win.ingest),
      .ctrl(ctrl.ingest),
      .defects(defects.src),
      .seeds(seeds.store),
      .carry(carry.sink),
      .csr(csr.ingest)
  );
endmodule
