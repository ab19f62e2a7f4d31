// sar_rfs_disc with its interfaces brought out as plain ports
module sar_rfs_disc_ports
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               s_iq_tvalid,
    input logic [IqWidth-1:0] s_iq_tdata,

    output logic   result_valid,
    output qubit_t result_qubit,
    output logic   result_bit_value,

    input  logic                table_readout_en,
    input  logic                table_req,
    input  logic                table_we,
    input  logic [QubitWidth:0] table_addr,
    input  logic [        31:0] table_wdata,
    output logic [        31:0] table_rdata,

    output logic iq,
    output logic iq_drop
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

  sar_rfs_res_if result ();
  sar_rfs_tab_if table_win ();
  sar_rfs_cnt_if counters ();

  assign result_valid = result.valid;
  assign result_qubit = result.qubit;
  assign result_bit_value = result.bit_value;

  assign table_win.readout_en = table_readout_en;
  assign table_win.req = table_req;
  assign table_win.we = table_we;
  assign table_win.addr = table_addr;
  assign table_win.wdata = table_wdata;
  assign table_rdata = table_win.rdata;

  assign iq = counters.iq;
  assign iq_drop = counters.iq_drop;

  sar_rfs_disc u_disc (
      .clk        (clk),
      .rst_n      (reset_n),
      .s_iq_tvalid(s_iq_tvalid),
      .s_iq_tdata (s_iq_tdata),
      .result     (result.disc),
      .table_win  (table_win.disc),
      .counters   (counters.disc)
  );
endmodule
