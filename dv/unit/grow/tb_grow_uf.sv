module tb_grow_uf
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic clear,
    input int unsigned stall_percent,
    input int unsigned max_latency,
    sar_uf_if.server lanes
);

  typedef struct {
    longint unsigned due;
    tag_t tag;
    uf_rsp_t rsp;
  } pending_t;

  uf_rec_t rec[RootRecords];
  pending_t pending[Lanes][$];
  longint unsigned now = 0;
  int unsigned errors = 0;
  int unsigned ops = 0;

  function automatic uf_rec_t fresh_record(int unsigned v);
    uf_rec_t r;
    r = '0;
    r.parent = vertex_t'(v);
    r.size = size_t'(1);
    return r;
  endfunction

  function automatic void reset_table();
    for (int unsigned v = 0; v < RootRecords; v++) begin
      rec[v] = fresh_record(v);
    end
  endfunction

  function automatic vertex_t find(vertex_t v);
    while (rec[v].parent != v) begin
      v = rec[v].parent;
    end
    return v;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("uf stand-in: %s", text);
  endfunction

  function automatic uf_rsp_t serve(uf_op_e op, vertex_t a, vertex_t b);
    uf_rsp_t rsp;
    vertex_t ra;
    vertex_t rb;
    vertex_t winner;
    vertex_t loser;
    rsp = '0;
    ops++;
    if (a >= vertex_t'(Vertices)) begin
      fail($sformatf("operand a %0d is not a check vertex", a));
      return rsp;
    end
    unique case (op)
      UF_FIND: begin
        ra = find(a);
        rsp.root_a = ra;
        rsp.root_rec_a = rec[ra];
        rsp.self_a = rec[a];
      end
      UF_SEED: begin
        if (rec[a].parent != a || rec[a].clustered) begin
          fail($sformatf("seed of vertex %0d, which is already clustered", a));
        end
        rsp.root_a = a;
        rsp.root_rec_a = rec[a];
        rsp.self_a = rec[a];
        rec[a].parity = 1'b1;
        rec[a].clustered = 1'b1;
        rec[a].defect = 1'b1;
      end
      UF_UNITE: begin
        rsp.newly_a = !rec[a].clustered;
        rec[a].clustered = 1'b1;
        ra = find(a);
        rsp.root_a = ra;
        rsp.root_rec_a = rec[ra];
        if (b == vertex_t'(BoundaryVertex)) begin
          rsp.root_b = b;
          rsp.root_rec_b = rec[b];
          rec[ra].boundary = 1'b1;
          rsp.new_root = ra;
          rsp.new_rec = rec[ra];
        end else begin
          if (b >= vertex_t'(Vertices) || b == a) begin
            fail($sformatf("unite of %0d with %0d", a, b));
            return rsp;
          end
          rsp.newly_b = !rec[b].clustered;
          rec[b].clustered = 1'b1;
          ra = find(a);
          rb = find(b);
          rsp.root_rec_a = rec[ra];
          rsp.root_b = rb;
          rsp.root_rec_b = rec[rb];
          if (ra == rb) begin
            rsp.same = 1'b1;
            rsp.new_root = ra;
            rsp.new_rec = rec[ra];
          end else begin
            if (rec[ra].size > rec[rb].size || (rec[ra].size == rec[rb].size && ra < rb)) begin
              winner = ra;
              loser  = rb;
            end else begin
              winner = rb;
              loser  = ra;
            end
            rec[loser].parent = winner;
            rec[winner].size = rec[winner].size + rec[loser].size;
            rec[winner].parity = rec[winner].parity ^ rec[loser].parity;
            rec[winner].boundary = rec[winner].boundary | rec[loser].boundary;
            rsp.new_root = winner;
            rsp.new_rec = rec[winner];
          end
        end
      end
      default: fail($sformatf("operation %s is not used in growth", op.name()));
    endcase
    return rsp;
  endfunction

  initial begin
    reset_table();
    lanes.rsp_valid = '0;
    lanes.req_ready = '0;
  end

  // an operation takes effect when it is accepted, and its response follows later
  always @(posedge clk) begin
    int pick;
    now++;
    if (!rst_n || clear) begin
      reset_table();
    end
    if (!rst_n || clear || abort) begin
      for (int i = 0; i < Lanes; i++) begin
        pending[i].delete();
      end
    end else begin
      for (int i = 0; i < Lanes; i++) begin
        if (lanes.req_valid[i] && lanes.req_ready[i]) begin
          pending[i].push_back('{due: now + longint'($urandom_range(max_latency, 1)),
                               tag: lanes.req_tag[i],
                               rsp: serve(lanes.req_op[i], lanes.req_a[i], lanes.req_b[i])});
        end
      end
    end

    // one due response per lane, chosen at random among those due
    for (int i = 0; i < Lanes; i++) begin
      lanes.rsp_valid[i] <= 1'b0;
      pick = -1;
      for (int k = 0; k < pending[i].size(); k++) begin
        if (pending[i][k].due <= now && (pick < 0 || $urandom_range(1) == 1)) begin
          pick = k;
        end
      end
      if (pick >= 0) begin
        lanes.rsp_valid[i] <= 1'b1;
        lanes.rsp_tag[i] <= pending[i][pick].tag;
        lanes.rsp[i] <= pending[i][pick].rsp;
        pending[i].delete(pick);
      end
      lanes.req_ready[i] <= rst_n && $urandom_range(99) >= stall_percent;
    end
  end

endmodule
