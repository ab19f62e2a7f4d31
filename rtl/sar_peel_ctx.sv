module sar_peel_ctx
  import sar_pkg::*;
#(
    parameter int unsigned Depth = StackDepth,
    parameter int unsigned RobDepth = 8,
    parameter int unsigned QueryDepth = 4,
    parameter int unsigned EmitDepth = 4,
    localparam int unsigned IndexWidth = $clog2(Depth + 1),
    localparam int unsigned SeqWidth = DefectCountWidth,
    localparam int unsigned RobWidth = $clog2(RobDepth),
    localparam int unsigned EmitWidth = $clog2(EmitDepth)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic seed_load,
    input coord_t seed_vertex,
    input logic [SeqWidth-1:0] seed_seq,
    input logic [SeqWidth-1:0] turn,
    input logic root_conflict,
    output logic idle,
    output logic claim_pending,
    output vertex_t claim_root,
    output logic turn_done,

    output logic uf_req_valid,
    input logic uf_req_ready,
    output uf_op_e uf_req_op,
    output vertex_t uf_req_a,
    output tag_t uf_req_tag,
    output peel_update_t uf_req_peel,
    input logic uf_rsp_valid,
    input tag_t uf_rsp_tag,
    input uf_rsp_t uf_rsp,

    output logic query_valid,
    input logic query_ready,
    output coord_t query_vertex,
    input logic edges_valid,
    input incident_t edges[IncidentSlots],

    output logic emit_valid,
    input logic emit_ready,
    output edge_ref_t emit_edge,

    output logic fail
);

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    coord_t vertex;
    edge_ref_t tree_edge;
    index_t parent;
    logic defect;
  } entry_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_FIND,
    S_TURN,
    S_CLAIM,
    S_SEARCH,
    S_LINK,
    S_WALK,
    S_FAIL
  } state_e;

  // tag kinds on the lane
  localparam logic [1:0] KindPeel = 2'd0;
  localparam logic [1:0] KindFind = 2'd1;
  localparam logic [1:0] KindClaim = 2'd2;

  state_e state;
  logic [SeqWidth-1:0] seq;
  coord_t seed;

  // lane request register
  logic lane_valid;
  uf_op_e lane_op;
  vertex_t lane_a;
  tag_t lane_tag;
  logic lane_fire;
  logic lane_free;

  // response decode
  logic [1:0] rsp_kind;
  logic rsp_find;
  logic rsp_claim;
  logic rsp_peel;
  logic [RobWidth-1:0] rsp_slot;

  // stack
  logic stack_req;
  logic stack_we;
  logic [$clog2(Depth)-1:0] stack_addr;
  entry_t stack_wdata;
  entry_t stack_rdata;
  index_t push_ptr;
  index_t visit_ptr;
  index_t walk_ptr;

  // cluster state
  logic odd_total;
  logic has_link;
  index_t link_index;
  edge_ref_t link_edge;
  logic [Depth-1:0] residual;
  logic [Depth-1:0] residual_toggle;
  logic link_toggle;

  // query side
  logic visit_pending;
  index_t visit_index;
  logic visit_space;
  logic fill;
  index_t fill_index;
  coord_t next_target;
  edge_ref_t next_edge;
  index_t head_index;
  logic query_empty;

  // reach candidate
  logic cand_valid;
  coord_t cand_target;
  edge_ref_t cand_edge;
  index_t cand_parent;
  logic cand_load;
  logic cand_room;
  logic duplicate;
  logic issue;
  logic allocate;

  // reorder buffer of reach requests
  logic [RobDepth-1:0] rob_valid;
  logic [RobDepth-1:0] rob_done;
  logic [RobDepth-1:0] rob_reached;
  logic [RobDepth-1:0] rob_defect;
  coord_t rob_vertex[RobDepth];
  edge_ref_t rob_edge[RobDepth];
  index_t rob_parent[RobDepth];
  logic [RobWidth-1:0] rob_head;
  logic [RobWidth-1:0] rob_tail;
  logic [RobWidth:0] rob_count;
  logic rob_full;
  logic retire;
  logic head_response;
  logic head_reached;
  logic head_defect;
  logic push;
  logic overflow;

  // walk
  logic walk_pending;
  index_t walk_index;
  logic walk_odd;
  logic walk_end;
  logic seed_odd;
  logic link_missing;
  logic searching;
  logic search_done;
  logic start;
  logic visit_read;
  logic visit_bypass;
  logic walk_read;
  logic link_needed;

  // emit queue
  edge_ref_t emit_q[EmitDepth];
  logic [EmitWidth-1:0] emit_head;
  logic [EmitWidth-1:0] emit_tail;
  logic [EmitWidth:0] emit_count;
  logic emit_push;
  edge_ref_t emit_push_edge;
  logic emit_pop;

  assign idle = state == S_IDLE;
  assign claim_pending = state == S_CLAIM;
  assign turn_done = state == S_TURN && seq == turn && (root_conflict || lane_free);

  // lane
  assign uf_req_valid = lane_valid;
  assign uf_req_op = lane_op;
  assign uf_req_a = lane_a;
  assign uf_req_tag = lane_tag;
  assign uf_req_peel = '{set_reached: lane_op == UF_PEEL, toggle_residual: 1'b0};
  assign lane_fire = lane_valid && uf_req_ready;
  assign lane_free = !lane_valid || lane_fire;

  assign rsp_kind = uf_rsp_tag[TagWidth-1-:2];
  assign rsp_slot = uf_rsp_tag[RobWidth-1:0];
  assign rsp_find = uf_rsp_valid && rsp_kind == KindFind && state == S_FIND;
  assign rsp_claim = uf_rsp_valid && rsp_kind == KindClaim && state == S_CLAIM;
  assign rsp_peel = uf_rsp_valid && rsp_kind == KindPeel && state == S_SEARCH;

  assign start = rsp_claim && !uf_rsp.was_claimed;

  // a vertex with a reach request in flight is already reached
  always_comb begin
    duplicate = 1'b0;
    for (int unsigned r = 0; r < RobDepth; r++) begin
      if (rob_valid[r] && rob_vertex[r] == cand_target) begin
        duplicate = 1'b1;
      end
    end
  end

  assign rob_full = rob_count == (RobWidth + 1)'(RobDepth);
  assign issue = state == S_SEARCH && cand_valid && (duplicate || (lane_free && !rob_full));
  assign allocate = issue && !duplicate;
  assign cand_room = !cand_valid || issue;

  // retire in issue order, the oldest in the cycle of its response
  assign head_response = rsp_peel && rsp_slot == rob_head;
  assign head_reached = rob_done[rob_head] ? rob_reached[rob_head] : uf_rsp.self_a.reached;
  assign head_defect = rob_done[rob_head] ? rob_defect[rob_head] : uf_rsp.self_a.defect;
  assign retire = state == S_SEARCH && rob_valid[rob_head] && (rob_done[rob_head] || head_response);
  assign push = retire && !head_reached;
  assign overflow = push && push_ptr == index_t'(Depth);

  // stack port: start write, then pushes, then visit and walk reads
  assign visit_read = state == S_SEARCH && !push && visit_ptr < push_ptr && visit_space;

  // A push that the visit pointer is waiting for goes to the query buffer at once and skips
  // the stack read.
  assign visit_bypass = push && !overflow && visit_ptr == push_ptr && !visit_pending && visit_space;
  assign walk_read = state == S_WALK && walk_ptr != '0 &&
      (emit_count + (EmitWidth + 1)'(walk_pending)) < (EmitWidth + 1)'(EmitDepth);

  always_comb begin
    stack_req = 1'b0;
    stack_we = 1'b0;
    stack_addr = '0;
    stack_wdata = '{vertex: seed, tree_edge: '0, parent: '0, defect: 1'b1};
    if (start) begin
      stack_req = 1'b1;
      stack_we  = 1'b1;
    end else if (push && !overflow) begin
      stack_req = 1'b1;
      stack_we = 1'b1;
      stack_addr = push_ptr[$clog2(Depth)-1:0];
      stack_wdata = '{
          vertex: rob_vertex[rob_head],
          tree_edge: rob_edge[rob_head],
          parent: rob_parent[rob_head],
          defect: head_defect
      };
    end else if (visit_read) begin
      stack_req  = 1'b1;
      stack_addr = visit_ptr[$clog2(Depth)-1:0];
    end else if (walk_read) begin
      stack_req  = 1'b1;
      stack_addr = walk_ptr[$clog2(Depth)-1:0];
    end
  end

  sar_ram_if #(
      .WIDTH($bits(entry_t)),
      .DEPTH(Depth)
  ) stack_port ();

  assign stack_port.req = stack_req;
  assign stack_port.we = stack_we;
  assign stack_port.addr = stack_addr;
  assign stack_port.wdata = stack_wdata;
  assign stack_rdata = stack_port.rdata;

  sar_ram_sp #(
      .WIDTH($bits(entry_t)),
      .DEPTH(Depth)
  ) u_stack (
      .clk (clk),
      .port(stack_port.mem)
  );

  // incident-edge queries and their responses
  sar_peel_query #(
      .Depth(Depth),
      .QueryDepth(QueryDepth)
  ) u_query (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .searching(searching),
      .seed(seed),
      .visit_pending(visit_pending),
      .stack_vertex(stack_rdata.vertex),
      .stack_tree_edge(stack_rdata.tree_edge),
      .visit_index(visit_index),
      .visit_bypass(visit_bypass),
      .bypass_vertex(rob_vertex[rob_head]),
      .bypass_tree_edge(rob_edge[rob_head]),
      .bypass_index(push_ptr),
      .visit_space(visit_space),
      .query_valid(query_valid),
      .query_ready(query_ready),
      .query_vertex(query_vertex),
      .edges_valid(edges_valid),
      .edges(edges),
      .fill(fill),
      .fill_index(fill_index),
      .cand_room(cand_room),
      .cand_load(cand_load),
      .next_target(next_target),
      .next_edge(next_edge),
      .head_index(head_index),
      .empty(query_empty)
  );

  assign search_done = state == S_SEARCH && visit_ptr == push_ptr && !visit_pending &&
      query_empty && !cand_valid && rob_count == '0 && !lane_valid;
  assign link_needed = odd_total && has_link;
  assign walk_odd = walk_pending && (stack_rdata.defect ^ residual[walk_index]);
  assign walk_end = state == S_WALK && walk_ptr == '0 && !walk_pending;
  assign seed_odd = !residual[0];
  assign searching = state == S_SEARCH;
  assign link_missing = search_done && odd_total && !has_link;

  // context state
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= S_IDLE;
      fail  <= 1'b0;
    end else begin
      fail <= 1'b0;
      unique case (state)
        S_IDLE: begin
          if (seed_load) begin
            state <= S_FIND;
          end
        end
        S_FIND: begin
          if (rsp_find) begin
            state <= S_TURN;
          end
        end
        S_TURN: begin
          if (turn_done) begin
            state <= root_conflict ? S_IDLE : S_CLAIM;
          end
        end
        S_CLAIM: begin
          if (rsp_claim) begin
            state <= uf_rsp.was_claimed ? S_IDLE : S_SEARCH;
          end
        end
        S_SEARCH: begin
          if (overflow) begin
            state <= S_FAIL;
            fail  <= 1'b1;
          end else if (search_done) begin
            state <= S_LINK;
          end
        end
        S_LINK: begin
          if (!link_needed || emit_count != (EmitWidth + 1)'(EmitDepth)) begin
            state <= S_WALK;
          end
        end
        S_WALK: begin
          if (walk_end) begin
            state <= S_IDLE;
          end
        end
        S_FAIL: ;
      endcase
    end
  end

  // seed and root
  always_ff @(posedge clk) begin
    if (seed_load && state == S_IDLE) begin
      seed <= seed_vertex;
      seq  <= seed_seq;
    end
    if (rsp_find) begin
      claim_root <= uf_rsp.root_a;
    end
  end

  // lane request
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lane_valid <= 1'b0;
    end else if (state == S_IDLE && seed_load) begin
      lane_valid <= 1'b1;
      lane_op <= UF_FIND;
      lane_a <= vertex_index(seed_vertex);
      lane_tag <= {KindFind, (TagWidth - 2)'(0)};
    end else if (turn_done && !root_conflict) begin
      lane_valid <= 1'b1;
      lane_op <= UF_CLAIM;
      lane_a <= claim_root;
      lane_tag <= {KindClaim, (TagWidth - 2)'(0)};
    end else if (allocate) begin
      lane_valid <= 1'b1;
      lane_op <= UF_PEEL;
      lane_a <= vertex_index(cand_target);
      lane_tag <= {KindPeel, (TagWidth - 2 - RobWidth)'(0), rob_tail};
    end else if (lane_fire) begin
      lane_valid <= 1'b0;
    end
  end

  // stack pointers and cluster state
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      push_ptr <= '0;
      visit_ptr <= '0;
      walk_ptr <= '0;
      visit_pending <= 1'b0;
      walk_pending <= 1'b0;
      has_link <= 1'b0;
      odd_total <= 1'b0;
    end else begin
      visit_pending <= visit_read;
      walk_pending  <= walk_read;
      if (start) begin
        push_ptr  <= index_t'(1);
        visit_ptr <= '0;
        has_link  <= 1'b0;
        odd_total <= 1'b1;
      end
      if (push && !overflow) begin
        push_ptr  <= push_ptr + index_t'(1);
        odd_total <= odd_total ^ head_defect;
      end
      if (visit_read || visit_bypass) begin
        visit_ptr   <= visit_ptr + index_t'(1);
        visit_index <= visit_ptr;
      end
      if (fill && !has_link && searching) begin
        for (int unsigned s = IncidentSlots; s > 0; s--) begin
          if (edges[s-1].valid && edges[s-1].state.grown && edges[s-1].other_boundary) begin
            has_link   <= 1'b1;
            link_edge  <= edges[s-1].edge_ref;
            link_index <= fill_index;
          end
        end
      end
      if (state == S_LINK) begin
        walk_ptr <= push_ptr - index_t'(1);
      end
      if (walk_read) begin
        walk_ptr   <= walk_ptr - index_t'(1);
        walk_index <= walk_ptr;
      end
    end
  end

  // residual parity of every stack entry
  // An odd cluster toggles its link vertex before the walk, so the walk itself emits the tree
  // path from the link vertex to the seed and leaves the seed even. Each entry decodes its own
  // toggle, so that no read by a late index comes before the write.
  assign link_toggle = state == S_LINK && link_needed && emit_count != (EmitWidth + 1)'(EmitDepth);

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      residual_toggle[i] = (link_toggle && link_index == index_t'(i)) ||
          (walk_odd && stack_rdata.parent == index_t'(i));
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      residual <= '0;
    end else begin
      residual <= residual ^ residual_toggle;
    end
  end

  // reach candidate
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cand_valid <= 1'b0;
    end else if (cand_room) begin
      cand_valid <= cand_load;
    end
  end

  // Loading on room alone, whether or not a target is ready, keeps the head select off the load
  // enable.
  always_ff @(posedge clk) begin
    if (cand_room) begin
      cand_target <= next_target;
      cand_edge   <= next_edge;
      cand_parent <= head_index;
    end
  end

  // reorder buffer
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rob_valid <= '0;
      rob_head  <= '0;
      rob_tail  <= '0;
      rob_count <= '0;
    end else begin
      if (allocate) begin
        rob_valid[rob_tail] <= 1'b1;
        rob_done[rob_tail] <= 1'b0;
        rob_vertex[rob_tail] <= cand_target;
        rob_edge[rob_tail] <= cand_edge;
        rob_parent[rob_tail] <= cand_parent;
        rob_tail <= rob_tail + 1'b1;
      end
      if (rsp_peel && rob_valid[rsp_slot]) begin
        rob_done[rsp_slot] <= 1'b1;
        rob_reached[rsp_slot] <= uf_rsp.self_a.reached;
        rob_defect[rsp_slot] <= uf_rsp.self_a.defect;
      end
      if (retire) begin
        rob_valid[rob_head] <= 1'b0;
        rob_head <= rob_head + 1'b1;
      end
      rob_count <= rob_count + (RobWidth + 1)'(allocate) - (RobWidth + 1)'(retire);
    end
  end

  // correction edges of this context
  assign emit_pop   = emit_valid && emit_ready;
  assign emit_valid = emit_count != '0;
  assign emit_edge  = emit_q[emit_head];

  always_comb begin
    emit_push = 1'b0;
    emit_push_edge = stack_rdata.tree_edge;
    if (link_toggle) begin
      emit_push = 1'b1;
      emit_push_edge = link_edge;
    end else if (walk_odd) begin
      emit_push = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      emit_head  <= '0;
      emit_tail  <= '0;
      emit_count <= '0;
    end else begin
      if (emit_push) begin
        emit_q[emit_tail] <= emit_push_edge;
        emit_tail <= emit_tail + 1'b1;
      end
      if (emit_pop) begin
        emit_head <= emit_head + 1'b1;
      end
      emit_count <= emit_count + (EmitWidth + 1)'(emit_push) - (EmitWidth + 1)'(emit_pop);
    end
  end

endmodule
