module sar_graph_lane
  import sar_pkg::*;
  import sar_graph_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic req_valid,
    output logic req_ready,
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
    output tag_t rsp_tag,
    output edge_state_t rsp_rdata,

    output logic busy
);

  typedef struct packed {
    store_loc_t loc;
    edge_op_e op;
    edge_state_t wdata;
    tag_t tag;
  } lane_entry_t;

  lane_entry_t incoming;
  logic take;
  logic advance;

  logic skid_valid_q;
  lane_entry_t skid_q;
  lane_entry_t cand_q;

  logic read_valid_q;
  bank_t read_bank_q;
  tag_t read_tag_q;

  logic data_valid_q;
  bank_t data_bank_q;
  tag_t data_tag_q;

  assign incoming = '{loc: store_loc(req_edge), op: req_op, wdata: req_wdata, tag: req_tag};

  // The request is taken whenever the skid register is empty, so that req_ready does not
  // depend on the bank grant. A request that meets a waiting candidate waits in the skid register.
  assign req_ready = !skid_valid_q && !flush;
  assign take = req_valid && req_ready;
  assign advance = !cand_valid || grant;

  // skid and candidate
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      skid_valid_q <= 1'b0;
      cand_valid   <= 1'b0;
    end else if (advance) begin
      skid_valid_q <= 1'b0;
      cand_valid   <= skid_valid_q || take;
    end else if (take) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !advance) begin
      skid_q <= incoming;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && (skid_valid_q || take)) begin
      cand_q <= skid_valid_q ? skid_q : incoming;
    end
  end

  assign cand_bank  = cand_q.loc.bank;
  assign cand_addr  = cand_q.loc.addr;
  assign cand_pos   = cand_q.loc.pos;
  assign cand_op    = cand_q.op;
  assign cand_wdata = cand_q.wdata;

  // read stage
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= cand_valid && grant;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid) begin
      read_bank_q <= cand_q.loc.bank;
      read_tag_q  <= cand_q.tag;
    end
  end

  // data stage
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      data_bank_q <= read_bank_q;
      data_tag_q  <= read_tag_q;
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
      rsp_tag   <= data_tag_q;
      rsp_rdata <= bank_state[data_bank_q];
    end
  end

  assign busy = skid_valid_q || cand_valid || read_valid_q || data_valid_q || rsp_valid;

endmodule
