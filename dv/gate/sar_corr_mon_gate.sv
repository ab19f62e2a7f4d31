module sar_corr_mon_gate
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic corr_valid,
    input edge_ref_t corr_edge_ref,
    input logic carry_valid,
    input check_mask_t carry_mask,
    input logic [2:0] phase,
    input logic open,
    input logic peel_start,
    input logic abort,
    input logic commit_req,
    input logic rec_failed,
    input logic [2:0] rec_cause,
    input logic top_open,
    input round_t last_round
);

  sar_corr_if corr ();
  sar_carry_if carry ();
  sar_ctrl_if ctrl ();

  assign corr.valid = corr_valid;
  assign corr.edge_ref = corr_edge_ref;
  assign carry.valid = carry_valid;
  assign carry.mask = carry_mask;

  // only the control signals that the monitor reads
  assign ctrl.phase = phase_e'(phase);
  assign ctrl.open = open;
  assign ctrl.peel_start = peel_start;
  assign ctrl.abort = abort;
  assign ctrl.commit_req = commit_req;
  assign ctrl.rec_failed = rec_failed;
  assign ctrl.rec_cause = cause_e'(rec_cause);
  assign ctrl.top_open = top_open;
  assign ctrl.last_round = last_round;

  sar_corr_mon u_corr_mon (
      .clk(clk),
      .rst_n(rst_n),
      .corr(corr.monitor),
      .carry(carry.monitor),
      .ctrl(ctrl.monitor)
  );

endmodule
