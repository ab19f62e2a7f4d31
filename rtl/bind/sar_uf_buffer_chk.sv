module sar_uf_buffer_chk
  import sar_pkg::*;
  import sar_uf_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic write_valid,
    input logic write_pair,
    input vertex_t winner_vertex,
    input vertex_t write_a_vertex,
    input vertex_t write_b_vertex,
    input logic [DEPTH-1:0] write_a_hit,
    input logic [DEPTH-1:0] write_b_hit,
    input logic [DEPTH-1:0] valid,
    input logic [DEPTH-1:0] dirty,
    input logic [DEPTH-1:0] pending,
    input vertex_t vertex[DEPTH],
    input logic [DEPTH-1:0] place_a,
    input logic [DEPTH-1:0] place_b,
    input logic [DEPTH-1:0] updated,
    input logic [DEPTH-1:0] issued,
    input logic [DEPTH-1:0] landed
);

  logic duplicate;
  logic [DEPTH-1:0] holds_a;
  logic [DEPTH-1:0] holds_b;
  logic flush_q;
  vertex_t updated_vertex;

  logic [DEPTH-1:0] issued_q;

  always_ff @(posedge clk) begin
    flush_q  <= flush;
    issued_q <= issued;
  end

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = i + 1; j < DEPTH; j++) begin
        duplicate = duplicate | (valid[i] && valid[j] && vertex[i] == vertex[j]);
      end
    end
  end

  always_comb begin
    updated_vertex = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (updated[i]) begin
        updated_vertex = updated_vertex | vertex[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      holds_a[i] = valid[i] && vertex[i] == write_a_vertex;
      holds_b[i] = valid[i] && vertex[i] == write_b_vertex;
    end
  end

  // the commit names every entry that holds a record it writes, from its masks of earlier cycles
  a_hit_a_exact :
  assert property (@(posedge clk) disable iff (!rst_n || flush) write_valid |-> write_a_hit == holds_a)
  else $error("the commit's entry mask of root a differs from the entries holding it");

  a_hit_b_exact :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      write_valid && write_pair |-> write_b_hit == holds_b)
  else $error("the commit's entry mask of root b differs from the entries holding it");

  a_one_entry_a_vertex :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("two buffer entries for one vertex");

  a_first_placed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) write_valid |-> $onehot(place_a))
  else $error("no room for a committed record");

  a_second_placed :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      write_valid && write_pair |-> $onehot(
      place_b
  ) && (place_a & place_b) == '0)
  else $error("no room for a linked record");

  a_updated_entry :
  assert property (@(posedge clk) disable iff (!rst_n || flush || flush_q) write_valid |=> $onehot(
      updated
  ) && (updated & ~valid) == '0 && updated_vertex == $past(
      winner_vertex
  ))
  else $error("the updated entry does not hold the committed record");

  a_issue_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) (issued & ~(valid & dirty & ~pending)) == '0)
  else $error("write-back of an entry that is clean or in flight");

  a_land_pending :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (landed & ~pending) == '0)
  else $error("write-back landed for no entry in flight");

  a_pending_lands :
  assert property (@(posedge clk) disable iff (!rst_n || flush || flush_q)
      |issued |=> landed == issued_q)
  else $error("write-back did not land one cycle after issue");
endmodule
