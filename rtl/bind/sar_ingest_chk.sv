module sar_ingest_chk
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic [BeatWidth-1:0] s_axis_tdata,

    input logic beat_valid,
    input logic beat_wait,
    input logic accept,
    input logic alloc,
    input logic [1:0] slot_count,
    input logic [1:0] release_count,
    input logic window_open,
    input logic win_end,
    input logic open,
    input logic open_req,
    input logic seq_close,
    input logic head_ready,
    input logic defects_valid
);

  // the source side of the stream handshake
  a_source_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ))
  else $error("source dropped or changed a beat before it was taken");

  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  a_tready_low_only_for_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axis_tready |-> beat_valid && beat_wait)
  else $error("s_axis_tready low with no beat waiting for a slot");

  a_wait_all_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_wait |-> slot_count == 2'(SlotCount) && !win_end)
  else $error("beat waits while a slot is free");

  // slot accounting
  a_alloc_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && alloc |-> slot_count < 2'(SlotCount) || release_count != 2'd0)
  else $error("slot taken with none free");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_count <= slot_count)
  else $error("release of %0d slots with %0d held", release_count, slot_count);

  a_open_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> slot_count != 2'd0)
  else $error("window opened with no slot held");

  a_open_req_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) open_req |-> slot_count != 2'd0)
  else $error("open_req with no slot held");

  a_end_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) win_end |-> window_open)
  else $error("win_end with no window open");

  a_seq_close_unready :
  assert property (@(posedge clk) disable iff (!rst_n) seq_close |-> window_open && !head_ready)
  else $error("seq_close on a ready window");

  a_defects_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) defects_valid |-> window_open)
  else $error("defect streamed with no window open");

endmodule
