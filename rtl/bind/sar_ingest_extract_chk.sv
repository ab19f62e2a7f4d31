module sar_ingest_extract_chk
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic defect_valid,
    input logic defect_ready,
    input coord_t defect_vertex,
    input logic [DefectCountWidth-1:0] count,
    input logic write,
    input logic seed_req,
    input logic fail_defect,
    input logic out_valid,
    input logic skid_valid,
    input logic scan_has,
    input check_mask_t scan_rest,
    input logic [CheckRows-1:0] scan_rows,
    input logic scan_last
);

  vertex_t last_vertex_q;
  logic last_valid_q;
  logic [CheckRows-1:0] rest_rows;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_valid_q  <= 1'b0;
      last_vertex_q <= '0;
    end else if (defect_valid && defect_ready) begin
      last_valid_q  <= 1'b1;
      last_vertex_q <= vertex_index(defect_vertex);
    end
  end

  a_defect_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      defect_valid && !defect_ready && !flush |=> defect_valid && $stable(
      defect_vertex
  ))
  else $error("defect dropped or changed before it was taken");

  a_defect_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      defect_valid && defect_ready && last_valid_q |-> vertex_index(
      defect_vertex
  ) > last_vertex_q)
  else $error("defect %0d after %0d", vertex_index(defect_vertex), last_vertex_q);

  a_defect_check_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      defect_valid |-> defect_vertex.row < RowWidth'(CheckRows) &&
      defect_vertex.slot < SlotWidth'(CheckSlots) && defect_vertex.round < round_t'(WindowRounds))
  else $error("defect outside the window");

  a_skid_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid)
  else $error("skid entry held with the output stage empty");

  // the row flags of the scan follow its remaining bits
  always_comb begin
    for (int unsigned r = 0; r < CheckRows; r++) begin
      rest_rows[r] = |scan_rest[r*CheckSlots+:CheckSlots];
    end
  end

  a_scan_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_has |-> scan_rows == rest_rows && scan_last == (scan_rest == '0))
  else $error("scan row flags %h for remaining bits %h", scan_rows, scan_rest);

  a_store_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DefectCountWidth'(DefectDepth))
  else $error("defect store count %0d", count);

  a_store_single_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(write && seed_req))
  else $error("seed read in the cycle of a store write");

  a_overflow_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_defect |-> count == DefectCountWidth'(DefectDepth))
  else $error("defect store overflow below its depth");

endmodule
