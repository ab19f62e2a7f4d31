module sar_grow_walk_chk
  import sar_pkg::*;
  import sar_grow_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [EntryCountWidth-1:0] bump,
    input logic [EntryCountWidth-1:0] stack,
    input logic free_push,
    input entry_t free_index,
    input logic alloc_pop,

    input logic   link_valid,
    input entry_t link_index,
    input logic   read_go,
    input entry_t read_index
);

  int unsigned failures = 0;

  // free stack model
  entry_t stack_model[LaneEntries];
  logic pop_pending_q;
  entry_t pop_expected_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pop_pending_q <= 1'b0;
    end else begin
      pop_pending_q <= alloc_pop;
      if (alloc_pop) begin
        pop_expected_q <= stack_model[stack-1'b1];
      end else if (free_push) begin
        stack_model[stack] <= free_index;
      end
    end
  end

  a_pool_order :
  assert property (@(posedge clk) disable iff (!rst_n) stack <= bump && bump <= EntryCountWidth'(LaneEntries))
  else begin
    failures++;
    $error("free pool: %0d entries stacked of %0d handed out", stack, bump);
  end

  a_pool_pop :
  assert property (@(posedge clk) disable iff (!rst_n || clear) alloc_pop |-> stack != 0)
  else begin
    failures++;
    $error("free stack read while empty");
  end

  a_pool_push :
  assert property (@(posedge clk) disable iff (!rst_n || clear) free_push |-> stack < bump)
  else begin
    failures++;
    $error("more entries freed than handed out");
  end

  a_link_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      link_valid |-> EntryCountWidth'(link_index) < bump)
  else begin
    failures++;
    $error("entry %0d linked but never handed out", link_index);
  end

  a_read_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      read_go |-> EntryCountWidth'(read_index) < bump && !link_valid)
  else begin
    failures++;
    $error("walk reads entry %0d, never handed out or under a write", read_index);
  end

  // The stack write lands a cycle late, so a pop right after a push must come from the bypass.
  a_pool_lifo :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pop_pending_q |-> link_valid && link_index == pop_expected_q)
  else begin
    failures++;
    $error("free stack popped entry %0d, last freed %0d", link_index, pop_expected_q);
  end

endmodule
