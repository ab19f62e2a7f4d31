module sar_graph_chk
  import sar_pkg::*;
  import sar_graph_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input phase_e phase,
    input logic   abort,
    input logic   clear,
    input logic   graph_idle,

    input logic [1:0] vtx_req_valid,
    input logic [1:0] vtx_req_ready,
    input coord_t vtx_req_vertex[2],
    input logic [1:0] vtx_req_expand,
    input tag_t vtx_req_tag[2],
    input logic [1:0] vtx_rsp_valid,
    input tag_t vtx_rsp_tag[2],
    input incident_t grow_rsp_edges[IncidentSlots],
    input incident_t peel_rsp_edges[IncidentSlots],

    input logic [Lanes-1:0] edge_req_valid,
    input logic [Lanes-1:0] edge_req_ready,
    input edge_op_e edge_req_op[Lanes],
    input edge_ref_t edge_req_edge[Lanes],
    input edge_state_t edge_req_wdata[Lanes],
    input tag_t edge_req_tag[Lanes],
    input logic [Lanes-1:0] edge_rsp_valid,
    input tag_t edge_rsp_tag[Lanes],
    input edge_state_t edge_rsp_rdata[Lanes],

    input logic [RequesterCount-1:0] request,
    input logic [RequesterCount-1:0] grant,
    input bank_mask_t need[RequesterCount],
    input logic [Banks-1:0] issue_valid,
    input bank_mask_t reserved,
    input bank_mask_t write_busy
);

  localparam int unsigned VertexInFlight = 6;
  localparam int unsigned EdgeInFlight = 4;
  localparam int unsigned IdleAfterAbort = 16;

  int unsigned failures = 0;

  // port 0 of the vertex side is grow, port 1 peel
  typedef struct packed {
    tag_t tag;
    logic expand;
  } vtx_entry_t;

  typedef struct packed {
    tag_t tag;
    edge_op_e op;
    edge_ref_t edge_ref;
    edge_state_t wdata;
  } edge_entry_t;

  logic flush;
  logic serve_grow;
  logic serve_peel;
  logic [Edges-1:0] fresh_taken;
  logic dropped;
  int unsigned vtx_count[2];
  int unsigned edge_count[Lanes];
  logic [Banks-1:0] granted_banks;
  bank_mask_t granted_union;
  logic granted_overlap;

  vtx_entry_t vtx_queue[2][$];
  edge_entry_t edge_queue[Lanes][$];

  assign flush = abort || clear;
  assign serve_grow = phase == PHASE_SEED || phase == PHASE_GROW;
  assign serve_peel = phase == PHASE_PEEL;

  // request handshakes
  for (genvar p = 0; p < 2; p++) begin : g_vtx_port
    coord_t vertex;
    coord_t vertex_q;
    logic   expand_q;
    tag_t   tag;
    tag_t   tag_q;

    assign vertex = vtx_req_vertex[p];
    assign tag = vtx_req_tag[p];

    // Past values are kept in registers of the checker, because Verilator takes $stable of a
    // signal declared in a generate loop from another iteration.
    always_ff @(posedge clk) begin
      vertex_q <= vertex;
      expand_q <= vtx_req_expand[p];
      tag_q <= tag;
    end

    a_vtx_hold :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        vtx_req_valid[p] && !vtx_req_ready[p] |=> vtx_req_valid[p])
    else begin
      failures++;
      $error("vertex port %0d dropped a waiting request", p);
    end

    a_vtx_stable :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        vtx_req_valid[p] && !vtx_req_ready[p] |=>
        vertex === vertex_q && vtx_req_expand[p] === expand_q && tag === tag_q)
    else begin
      failures++;
      $error("vertex port %0d changed a waiting request", p);
    end

    a_vtx_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        vtx_req_ready[p]
    ) && !$isunknown(
        vtx_rsp_valid[p]
    ))
    else begin
      failures++;
      $error("vertex port %0d handshake unknown", p);
    end

    a_vtx_vertex_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        vtx_req_valid[p] && vtx_req_ready[p] |->
        vertex.row < 4'd14 && vertex.slot < 3'd6 && vertex.round < 5'(WindowRounds))
    else begin
      failures++;
      $error("vertex port %0d took a vertex off the lattice", p);
    end

    a_vtx_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) vtx_count[p] <= VertexInFlight)
    else begin
      failures++;
      $error("vertex port %0d holds %0d queries", p, vtx_count[p]);
    end
  end

  a_grow_vtx_phase :
  assert property (@(posedge clk) disable iff (!rst_n) vtx_req_ready[0] |-> serve_grow)
  else begin
    failures++;
    $error("grow vertex port ready outside SEED and GROW");
  end

  a_peel_vtx_phase :
  assert property (@(posedge clk) disable iff (!rst_n) vtx_req_ready[1] |-> serve_peel)
  else begin
    failures++;
    $error("peel vertex port ready outside PEEL");
  end

  for (genvar p = 0; p < Lanes; p++) begin : g_edge_port
    edge_op_e op;
    edge_op_e op_q;
    edge_ref_t edge_ref;
    edge_ref_t edge_ref_q;
    edge_state_t wdata;
    edge_state_t wdata_q;
    edge_state_t rdata;
    tag_t tag;
    tag_t tag_q;

    assign op = edge_req_op[p];
    assign edge_ref = edge_req_edge[p];
    assign wdata = edge_req_wdata[p];
    assign tag = edge_req_tag[p];
    assign rdata = edge_rsp_rdata[p];

    always_ff @(posedge clk) begin
      op_q <= op;
      edge_ref_q <= edge_ref;
      wdata_q <= wdata;
      tag_q <= tag;
    end

    a_edge_rdata_known :
    assert property (@(posedge clk) disable iff (!rst_n) edge_rsp_valid[p] |-> !$isunknown(rdata))
    else begin
      failures++;
      $error("edge port %0d returned unknown state", p);
    end

    a_edge_hold :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        edge_req_valid[p] && !edge_req_ready[p] |=> edge_req_valid[p])
    else begin
      failures++;
      $error("edge port %0d dropped a waiting request", p);
    end

    a_edge_stable :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        edge_req_valid[p] && !edge_req_ready[p] |=>
        op === op_q && edge_ref === edge_ref_q && wdata === wdata_q && tag === tag_q)
    else begin
      failures++;
      $error("edge port %0d changed a waiting request", p);
    end

    a_edge_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        edge_req_ready[p]
    ) && !$isunknown(
        edge_rsp_valid[p]
    ))
    else begin
      failures++;
      $error("edge port %0d handshake unknown", p);
    end

    a_edge_op :
    assert property (@(posedge clk) disable iff (!rst_n)
        edge_req_valid[p] && edge_req_ready[p] |->
        op inside {EDGE_READ, EDGE_WRITE, EDGE_UNFREEZE} && edge_ref.round < 5'(WindowRounds) &&
        edge_ref.kind != 2'd3)
    else begin
      failures++;
      $error("edge port %0d took a malformed request", p);
    end

    a_edge_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) edge_count[p] <= EdgeInFlight)
    else begin
      failures++;
      $error("edge port %0d holds %0d requests", p, edge_count[p]);
    end

    a_edge_phase :
    assert property (@(posedge clk) disable iff (!rst_n) edge_req_ready[p] |-> serve_grow)
    else begin
      failures++;
      $error("edge port %0d ready outside SEED and GROW", p);
    end
  end

  // bank port use
  always_comb begin
    granted_union   = '0;
    granted_overlap = 1'b0;
    for (int unsigned r = 0; r < RequesterCount; r++) begin
      if (grant[r]) begin
        granted_overlap = granted_overlap || (granted_union & need[r]) != '0;
        granted_union   = granted_union | need[r];
      end
    end
    granted_banks = granted_union;
  end

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else begin
    failures++;
    $error("grant without request");
  end

  a_grant_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) !granted_overlap)
  else begin
    failures++;
    $error("one bank granted twice");
  end

  a_grant_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) (granted_banks & reserved) == '0)
  else begin
    failures++;
    $error("bank read granted into a reserved write-back cycle");
  end

  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (write_busy & ~$past(reserved)) == '0)
  else begin
    failures++;
    $error("bank write-back without a reservation");
  end

  a_issue_matches_grant :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid == granted_banks)
  else begin
    failures++;
    $error("bank issue does not follow the grants");
  end

  a_no_grant_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> grant == '0)
  else begin
    failures++;
    $error("grant during abort or clear");
  end

  // idle and abort
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      graph_idle |-> vtx_count[0] == 0 && vtx_count[1] == 0 &&
      edge_count[0] == 0 && edge_count[1] == 0 && edge_count[2] == 0 && edge_count[3] == 0 &&
      write_busy == '0)
  else begin
    failures++;
    $error("graph_idle with work in flight");
  end

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> ##[1:IdleAfterAbort] graph_idle)
  else begin
    failures++;
    $error("graph_idle not reached within %0d cycles of abort", IdleAfterAbort);
  end

  a_no_write_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) dropped |-> write_busy == '0)
  else begin
    failures++;
    $error("edge-state write after abort");
  end

  // in-order responses, and each fresh edge handed to one expand only
  always @(posedge clk) begin
    vtx_entry_t  vtx_head;
    edge_entry_t edge_head;
    edge_addr_t  address;

    if (!rst_n) begin
      for (int unsigned p = 0; p < 2; p++) begin
        vtx_queue[p].delete();
        vtx_count[p] <= 0;
      end
      for (int unsigned p = 0; p < Lanes; p++) begin
        edge_queue[p].delete();
        edge_count[p] <= 0;
      end
      fresh_taken <= '0;
      dropped <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (vtx_rsp_valid[p]) begin
          a_vtx_response_expected :
          assert (vtx_queue[p].size() > 0)
          else begin
            failures++;
            $error("vertex port %0d response without a request", p);
          end
          if (vtx_queue[p].size() > 0) begin
            vtx_head = vtx_queue[p].pop_front();
            a_vtx_response_order :
            assert (vtx_head.tag == vtx_rsp_tag[p])
            else begin
              failures++;
              $error("vertex port %0d response tag %0d, expected %0d", p, vtx_rsp_tag[p],
                     vtx_head.tag);
            end
            for (int unsigned k = 0; k < IncidentSlots; k++) begin
              incident_t slot;
              slot = (p == 0) ? grow_rsp_edges[k] : peel_rsp_edges[k];
              if (vtx_head.expand && slot.valid && !slot.state.stored) begin
                address = edge_addr(slot.edge_ref);
                a_fresh_once :
                assert (!fresh_taken[address])
                else begin
                  failures++;
                  $error("edge %0d handed out fresh twice", address);
                end
                fresh_taken[address] <= 1'b1;
              end
            end
          end
        end
        if (vtx_req_valid[p] && vtx_req_ready[p]) begin
          vtx_queue[p].push_back('{tag: vtx_req_tag[p], expand: vtx_req_expand[p]});
        end
      end

      for (int unsigned p = 0; p < Lanes; p++) begin
        if (edge_rsp_valid[p]) begin
          a_edge_response_expected :
          assert (edge_queue[p].size() > 0)
          else begin
            failures++;
            $error("edge port %0d response without a request", p);
          end
          if (edge_queue[p].size() > 0) begin
            edge_head = edge_queue[p].pop_front();
            a_edge_response_order :
            assert (edge_head.tag == edge_rsp_tag[p])
            else begin
              failures++;
              $error("edge port %0d response tag %0d, expected %0d", p, edge_rsp_tag[p],
                     edge_head.tag);
            end
            if (edge_head.op == EDGE_WRITE) begin
              fresh_taken[edge_addr(edge_head.edge_ref)] <= edge_head.wdata.stored;
            end
          end
        end
        if (edge_req_valid[p] && edge_req_ready[p]) begin
          edge_queue[p].push_back('{tag: edge_req_tag[p], op: edge_req_op[p],
                                  edge_ref: edge_req_edge[p], wdata: edge_req_wdata[p]});
        end
      end

      // abort and clear drop every request in flight
      if (flush) begin
        for (int unsigned p = 0; p < 2; p++) begin
          vtx_queue[p].delete();
        end
        for (int unsigned p = 0; p < Lanes; p++) begin
          edge_queue[p].delete();
        end
      end
      if (clear) begin
        fresh_taken <= '0;
      end

      if (abort) begin
        dropped <= 1'b1;
      end else if ((vtx_req_valid & vtx_req_ready) != '0 ||
                   (edge_req_valid & edge_req_ready) != '0) begin
        dropped <= 1'b0;
      end

      for (int unsigned p = 0; p < 2; p++) begin
        vtx_count[p] <= flush ? 0 : vtx_queue[p].size();
      end
      for (int unsigned p = 0; p < Lanes; p++) begin
        edge_count[p] <= flush ? 0 : edge_queue[p].size();
      end
    end
  end

endmodule
