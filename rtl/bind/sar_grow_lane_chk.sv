module sar_grow_lane_chk
  import sar_pkg::*;
  import sar_grow_pkg::*;
#(
    parameter int unsigned INSERT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic drop,
    input logic take,
    input logic quiet,

    input logic insert_push,
    input logic insert_pop,
    input int unsigned insert_count,

    input logic alloc_fail,
    input logic overflow,
    input int unsigned free_entries,
    input int unsigned unclaimed,
    input logic freed,
    input logic room,
    input logic job_alloc,

    input logic uf_rsp_hit,
    input logic uf_rsp_expected,
    input logic edge_rsp_hit,
    input logic edge_rsp_expected,
    input logic write_ack,
    input int unsigned writes
);

  int unsigned failures = 0;

  a_insert_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop)
      insert_push |-> insert_count < INSERT_DEPTH || insert_pop)
  else begin
    failures++;
    $error("insert queue written while full");
  end

  a_insert_filled :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop)
      insert_pop |-> insert_count != 0)
  else begin
    failures++;
    $error("insert queue read while empty");
  end

  a_overflow_follows :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop) alloc_fail |=> overflow)
  else begin
    failures++;
    $error("allocation failed without overflow");
  end

  // every queued edge holds a claim on one free entry, and a freed entry counts a cycle late
  a_claims_counted :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop)
      unclaimed + insert_count + int'(freed) == free_entries)
  else begin
    failures++;
    $error("%0d free entries, %0d queued edges, %0b freed, but %0d unclaimed", free_entries,
           insert_count, freed, unclaimed);
  end

  a_no_job_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop) !job_alloc)
  else begin
    failures++;
    $error("a grown edge with both ends unclustered took a new entry");
  end

  a_room_flag :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop) room == (unclaimed != 0))
  else begin
    failures++;
    $error("room reads %0b with %0d unclaimed entries", room, unclaimed);
  end

  a_alloc_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop) !alloc_fail)
  else begin
    failures++;
    $error("an allocation found no free entry in its lane");
  end

  a_take_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop) take |-> quiet)
  else begin
    failures++;
    $error("lists taken while the lane is busy");
  end

  a_uf_response_job :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop)
      uf_rsp_hit |-> uf_rsp_expected)
  else begin
    failures++;
    $error("root-table response for a job that does not wait for it");
  end

  a_edge_response_job :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop)
      edge_rsp_hit |-> edge_rsp_expected)
  else begin
    failures++;
    $error("edge response for a job that does not wait for it");
  end

  a_write_acks :
  assert property (@(posedge clk) disable iff (!rst_n || clear || drop) write_ack |-> writes != 0)
  else begin
    failures++;
    $error("edge write acknowledged but none open");
  end

endmodule
