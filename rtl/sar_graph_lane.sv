module sar_graph_lane
  import sar_pkg::*;
  import sar_graph_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic req_valid,
    output logic req_ready,
    input logic req_source,
    input edge_op_e req_op,
    input edge_ref_t req_edge,
    input edge_state_t req_wdata,
    input tag_t req_tag,

    output logic cand_valid,
    output bank_t cand_bank,
    output bank_addr_t cand_addr,
    output pos_t cand_pos,
    output edge_op_e cand_op,
    output edge_state_t cand_wdata,
    input logic grant,

    input edge_state_t bank_state[Banks],

    output logic rsp_valid,
    output logic rsp_source,
    output tag_t rsp_tag,
    output edge_state_t rsp_rdata,

    output logic busy
);

  store_loc_t req_loc;
  logic advance;

  logic cand_source_q;
  tag_t cand_tag_q;

  logic data_valid_q;
  logic data_source_q;
  bank_t data_bank_q;
  tag_t data_tag_q;

  assign req_loc   = store_loc(req_edge);
  assign advance   = !cand_valid || grant;
  assign req_ready = advance && !flush;

  // candidate
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cand_valid <= 1'b0;
    end else if (advance) begin
      cand_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && req_valid) begin
      cand_bank <= req_loc.bank;
      cand_addr <= req_loc.addr;
      cand_pos <= req_loc.pos;
      cand_op <= req_op;
      cand_wdata <= req_wdata;
      cand_source_q <= req_source;
      cand_tag_q <= req_tag;
    end
  end

  // data stage
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= cand_valid && grant;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid && grant) begin
      data_source_q <= cand_source_q;
      data_bank_q <= cand_bank;
      data_tag_q <= cand_tag_q;
    end
  end

  // response
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= data_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      rsp_source <= data_source_q;
      rsp_tag <= data_tag_q;
      rsp_rdata <= bank_state[data_bank_q];
    end
  end

  assign busy = cand_valid || data_valid_q || rsp_valid;

endmodule
