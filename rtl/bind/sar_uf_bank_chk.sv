module sar_uf_bank_chk
  import sar_uf_pkg::*;
#(
    parameter int unsigned SLOTS = 32,
    parameter int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned QueueCountWidth = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic compress_enable,
    input logic queue_push,
    input logic queue_pop,
    input logic [QueueCountWidth-1:0] queue_count,
    input logic [SLOTS-1:0] read_request,
    input logic [SLOTS-1:0] read_grant,
    input logic writeback_request,
    input logic writeback_issue,
    input logic mem_valid,
    input logic mem_enable,
    input access_e mem_kind,
    input logic result_valid
);

  // compression queue
  a_queue_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> 32'(queue_count) < QUEUE_DEPTH)
  else $error("compression queue pushed while full");

  a_queue_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count != '0)
  else $error("compression queue popped while empty");

  a_queue_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_DEPTH)
  else $error("compression queue count %0d", queue_count);

  a_queue_empty_outside_growth :
  assert property (@(posedge clk) disable iff (!rst_n) !compress_enable |=> queue_count == '0)
  else $error("compression queue kept outside growth");

  // twin of the proof cover c_queued_at_growth_end: seeding or growth ends by an abort while a
  // compression write is queued
  c_queued_at_growth_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      flush && compress_enable && queue_count != '0);

  // port
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_grant))
  else $error("several reads granted");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (read_grant & ~read_request) == '0)
  else $error("read granted without a request");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(|read_grant && writeback_issue))
  else $error("read and write-back in one cycle");

  a_writeback_requested :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_issue |-> writeback_request)
  else $error("write-back without a candidate");

  a_read_progress :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      |read_request && !writeback_request |-> |read_grant)
  else $error("read request left idle");

  a_compress_in_growth :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_enable && mem_kind == ACCESS_COMPRESS |-> compress_enable)
  else $error("compression write outside growth");

  a_nothing_lands_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !mem_enable)
  else $error("access during abort or clear");

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !mem_valid && !result_valid)
  else $error("access left after abort or clear");
endmodule
