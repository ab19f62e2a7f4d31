module sar_corr_mon
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sar_corr_if.monitor corr,
    sar_carry_if.monitor carry,
    sar_ctrl_if.monitor ctrl
);

  import "DPI-C" function void sar_mon_open();
  import "DPI-C" function void sar_mon_phase(input int phase);
  import "DPI-C" function void sar_mon_peel_start();
  import "DPI-C" function void sar_mon_edge(input int addr, input int round, input int kind);
  import "DPI-C" function void sar_mon_abort(input int phase);
  import "DPI-C" function void sar_mon_commit(input bit failed, input int cause, input bit top_open,
                                              input int last_round);
  import "DPI-C" function void sar_mon_carry(input bit [Checks-1:0] mask);

  phase_e phase_seen;
  logic in_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_seen <= PHASE_IDLE;
      in_window  <= 1'b0;
    end else begin
      if (ctrl.open) sar_mon_open();
      if (ctrl.phase != phase_seen) sar_mon_phase(int'(ctrl.phase));
      phase_seen <= ctrl.phase;
      if (ctrl.peel_start) begin
        sar_mon_peel_start();
        in_window <= 1'b1;
      end
      if (corr.valid) begin
        sar_mon_edge(int'(edge_addr(corr.edge_ref)), int'(corr.edge_ref.round),
                     int'(corr.edge_ref.kind));
      end
      if (ctrl.abort) sar_mon_abort(int'(ctrl.phase));
      if (ctrl.commit_req) begin
        sar_mon_commit(ctrl.rec_failed, int'(ctrl.rec_cause), ctrl.top_open, int'(ctrl.last_round));
        in_window <= 1'b0;
      end
      if (carry.valid) sar_mon_carry(carry.mask);
    end
  end

  // pulses and the correction stream
  peel_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.peel_start |=> !ctrl.peel_start);
  commit_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.commit_req |=> !ctrl.commit_req);
  edge_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr.valid |-> in_window || ctrl.peel_start);
  edge_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) corr.valid |-> corr.edge_ref.kind != 2'd3);
  edge_exists_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr.valid |-> edge_exists(corr.edge_ref, ctrl.last_round, ctrl.top_open));

endmodule
