module sar_ingest_extract
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // drops every round and defect in flight and empties the store
    input logic flush,

    input  logic        round_valid,
    output logic        round_ready,
    input  check_mask_t round_mask,
    input  round_t      round_local,

    sar_defect_if.src   defects,
    sar_seedrd_if.store seeds,

    output logic fail_defect,
    output logic idle
);

  localparam int unsigned StoreAddrWidth = $clog2(DefectDepth);
  localparam int unsigned CoordWidth = $bits(coord_t);

  // constant masks that turn a one-hot check into its row and slot
  typedef logic [RowWidth-1:0][Checks-1:0] row_masks_t;
  typedef logic [SlotWidth-1:0][Checks-1:0] slot_masks_t;

  function automatic row_masks_t make_row_masks();
    row_masks_t masks;
    masks = '0;
    for (int unsigned c = 0; c < Checks; c++) begin
      for (int unsigned b = 0; b < RowWidth; b++) begin
        masks[b][c] = 1'(((c / CheckSlots) >> b) & 1);
      end
    end
    return masks;
  endfunction

  function automatic slot_masks_t make_slot_masks();
    slot_masks_t masks;
    masks = '0;
    for (int unsigned c = 0; c < Checks; c++) begin
      for (int unsigned b = 0; b < SlotWidth; b++) begin
        masks[b][c] = 1'(((c % CheckSlots) >> b) & 1);
      end
    end
    return masks;
  endfunction

  localparam row_masks_t RowMasks = make_row_masks();
  localparam slot_masks_t SlotMasks = make_slot_masks();

  // scan stage
  logic                               scan_valid_q;
  check_mask_t                        scan_mask_q;
  round_t                             scan_round_q;
  check_mask_t                        scan_lowest;
  check_mask_t                        scan_below;
  logic                               scan_has;
  logic                               scan_last;

  // encode stage
  logic                               pick_valid_q;
  check_mask_t                        pick_onehot_q;
  round_t                             pick_round_q;
  coord_t                             pick_coord;

  // output stage and store
  logic                               out_valid_q;
  coord_t                             out_coord_q;
  logic        [DefectCountWidth-1:0] count_q;
  logic                               overflow_q;
  logic                               write_q;
  logic        [  StoreAddrWidth-1:0] write_addr_q;
  coord_t                             write_data_q;

  logic                               out_ready;
  logic                               pick_ready;
  logic                               pick_take;
  logic                               scan_advance;
  logic                               store_full;

  // lowest set bit, by a log-depth prefix or
  always_comb begin
    scan_below = scan_mask_q << 1;
    for (int unsigned k = 1; k < Checks; k = k * 2) begin
      scan_below = scan_below | (scan_below << k);
    end
    scan_lowest = scan_mask_q & ~scan_below;
  end

  assign scan_has = scan_valid_q && (scan_mask_q != '0);

  // backpressure chain
  assign out_ready = !out_valid_q || defects.ready;
  assign pick_ready = !pick_valid_q || out_ready;
  assign scan_advance = scan_has && pick_ready && !overflow_q;
  assign scan_last = !(|(scan_mask_q & scan_below));
  assign round_ready = (!scan_has || (scan_advance && scan_last)) && !overflow_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_valid_q <= 1'b0;
      scan_mask_q  <= '0;
      scan_round_q <= '0;
    end else if (round_valid && round_ready) begin
      scan_valid_q <= 1'b1;
      scan_mask_q  <= round_mask;
      scan_round_q <= round_local;
    end else if (scan_advance) begin
      scan_mask_q <= scan_mask_q & ~scan_lowest;
    end else if (!scan_has) begin
      scan_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pick_valid_q <= 1'b0;
    end else if (pick_ready) begin
      pick_valid_q <= scan_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_advance) begin
      pick_onehot_q <= scan_lowest;
      pick_round_q  <= scan_round_q;
    end
  end

  // one-hot to row and slot
  always_comb begin
    pick_coord.round = pick_round_q;
    for (int unsigned b = 0; b < RowWidth; b++) begin
      pick_coord.row[b] = |(pick_onehot_q & RowMasks[b]);
    end
    for (int unsigned b = 0; b < SlotWidth; b++) begin
      pick_coord.slot[b] = |(pick_onehot_q & SlotMasks[b]);
    end
  end

  assign store_full = count_q == DefectCountWidth'(DefectDepth);
  assign pick_take  = pick_valid_q && out_ready && !overflow_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_q <= 1'b0;
      count_q <= '0;
      overflow_q <= 1'b0;
      fail_defect <= 1'b0;
      write_q <= 1'b0;
    end else begin
      fail_defect <= 1'b0;
      write_q <= 1'b0;
      if (out_valid_q && defects.ready) begin
        out_valid_q <= 1'b0;
      end
      if (pick_take && store_full) begin
        overflow_q  <= 1'b1;
        fail_defect <= 1'b1;
      end else if (pick_take) begin
        out_valid_q <= 1'b1;
        count_q <= count_q + 1'b1;
        write_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take && !store_full) begin
      out_coord_q  <= pick_coord;
      write_addr_q <= count_q[StoreAddrWidth-1:0];
      write_data_q <= pick_coord;
    end
  end

  assign defects.valid  = out_valid_q;
  assign defects.vertex = out_coord_q;

  // defect store; seed reads come only after extraction has ended
  sar_ram_if #(
      .WIDTH(CoordWidth),
      .DEPTH(DefectDepth)
  ) store ();

  assign store.req = write_q || seeds.req;
  assign store.we = write_q;
  assign store.addr = write_q ? write_addr_q : seeds.index;
  assign store.wdata = write_data_q;

  sar_ram_sp #(
      .WIDTH(CoordWidth),
      .DEPTH(DefectDepth)
  ) u_store (
      .clk (clk),
      .port(store.mem)
  );

  assign seeds.count = count_q;
  assign seeds.rdata = store.rdata;

  assign idle = !scan_valid_q && !pick_valid_q && !out_valid_q && !write_q;

endmodule
