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

  typedef logic [CheckRows-1:0] row_flags_t;
  typedef logic [CheckSlots-1:0] slot_bits_t;

  // lowest set bit, the rows left behind it and whether it is the last
  typedef struct packed {
    check_mask_t pick;
    row_flags_t  rows;
    logic        last;
  } search_t;

  function automatic row_flags_t rows_with_bits(check_mask_t mask);
    row_flags_t rows;
    for (int unsigned r = 0; r < CheckRows; r++) begin
      rows[r] = |mask[r*CheckSlots+:CheckSlots];
    end
    return rows;
  endfunction

  // The search takes the lowest row from the row flags and then the lowest slot of that row,
  // which keeps it off an 84-bit priority chain. Each row is searched and checked for a second
  // bit on its own and the row flags only select the result, so the last-defect flag does not
  // wait for the first row to be gathered through a mux.
  function automatic search_t search(check_mask_t mask, row_flags_t rows);
    row_flags_t first_row;
    row_flags_t several;
    slot_bits_t bits;
    logic row_seen;
    logic slot_seen;
    logic rows_paired;
    search_t result;
    row_seen = 1'b0;
    for (int unsigned r = 0; r < CheckRows; r++) begin
      first_row[r] = rows[r] && !row_seen;
      row_seen = row_seen || rows[r];
    end

    for (int unsigned r = 0; r < CheckRows; r++) begin
      bits = mask[r*CheckSlots+:CheckSlots];
      slot_seen = 1'b0;
      several[r] = 1'b0;
      for (int unsigned k = 0; k < CheckSlots; k++) begin
        result.pick[r*CheckSlots+k] = first_row[r] && bits[k] && !slot_seen;
        slot_seen = slot_seen || bits[k];
        for (int unsigned j = 0; j < k; j++) begin
          several[r] = several[r] || (bits[j] && bits[k]);
        end
      end
    end

    rows_paired = 1'b0;
    for (int unsigned r = 0; r < CheckRows; r++) begin
      for (int unsigned j = 0; j < r; j++) begin
        rows_paired = rows_paired || (rows[j] && rows[r]);
      end
    end

    result.rows = rows & ~(first_row & ~several);
    result.last = !rows_paired && (first_row & several) == '0;
    return result;
  endfunction

  localparam row_masks_t RowMasks = make_row_masks();
  localparam slot_masks_t SlotMasks = make_slot_masks();

  // round stage
  logic                               round_valid_q;
  check_mask_t                        round_mask_q;
  round_t                             round_local_q;

  // scan stage: the defect picked next and the bits behind it
  logic                               scan_has_q;
  check_mask_t                        scan_pick_q;
  check_mask_t                        scan_rest_q;
  row_flags_t                         scan_rows_q;
  logic                               scan_last_q;
  round_t                             scan_round_q;
  search_t                            load_search;
  search_t                            next_search;
  logic                               scan_load;
  logic                               scan_advance;

  // encode stage
  logic                               pick_valid_q;
  check_mask_t                        pick_onehot_q;
  round_t                             pick_round_q;
  coord_t                             pick_coord;
  logic                               pick_ready;
  logic                               pick_take;

  // output stage with a skid entry, and the store
  logic                               out_valid_q;
  coord_t                             out_coord_q;
  logic                               skid_valid_q;
  coord_t                             skid_coord_q;
  logic                               out_ready;
  logic                               out_pop;
  logic                               out_push;
  logic        [DefectCountWidth-1:0] count_q;
  logic                               overflow_q;
  logic                               write_q;
  logic        [  StoreAddrWidth-1:0] write_addr_q;
  coord_t                             write_data_q;
  logic                               store_full;

  // Every ready below comes from registers. The skid entry keeps defects.ready out of the
  // scan, and the round stage keeps the slot read out of the bit search.
  assign out_ready = !skid_valid_q;
  assign pick_ready = !pick_valid_q || out_ready;
  assign scan_advance = scan_has_q && pick_ready && !overflow_q;
  assign scan_load = round_valid_q && (!scan_has_q || (scan_advance && scan_last_q)) && !overflow_q;
  assign round_ready = (!round_valid_q || scan_load) && !overflow_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      round_valid_q <= 1'b0;
    end else if (round_ready) begin
      round_valid_q <= round_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid && round_ready) begin
      round_mask_q  <= round_mask;
      round_local_q <= round_local;
    end
  end

  assign load_search = search(round_mask_q, rows_with_bits(round_mask_q));
  assign next_search = search(scan_rest_q, scan_rows_q);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_has_q <= 1'b0;
    end else if (scan_load) begin
      scan_has_q <= round_mask_q != '0;
    end else if (scan_advance) begin
      scan_has_q <= !scan_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_load) begin
      scan_pick_q  <= load_search.pick;
      scan_rest_q  <= round_mask_q & ~load_search.pick;
      scan_rows_q  <= load_search.rows;
      scan_last_q  <= load_search.last;
      scan_round_q <= round_local_q;
    end else if (scan_advance) begin
      scan_pick_q <= next_search.pick;
      scan_rest_q <= scan_rest_q & ~next_search.pick;
      scan_rows_q <= next_search.rows;
      scan_last_q <= next_search.last;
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
      pick_onehot_q <= scan_pick_q;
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
  assign pick_take = pick_valid_q && out_ready && !overflow_q;
  assign out_push = pick_take && !store_full;
  assign out_pop = out_valid_q && defects.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      count_q <= '0;
      overflow_q <= 1'b0;
      fail_defect <= 1'b0;
      write_q <= 1'b0;
    end else begin
      if (!out_valid_q || out_pop) begin
        out_valid_q <= skid_valid_q || out_push;
      end
      if (out_push && out_valid_q && !out_pop) begin
        skid_valid_q <= 1'b1;
      end else if (out_pop) begin
        skid_valid_q <= 1'b0;
      end
      fail_defect <= pick_take && store_full;
      if (pick_take && store_full) begin
        overflow_q <= 1'b1;
      end
      write_q <= out_push;
      if (out_push) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!out_valid_q || out_pop) begin
      out_coord_q <= skid_valid_q ? skid_coord_q : pick_coord;
    end
    if (out_push && out_valid_q && !out_pop) begin
      skid_coord_q <= pick_coord;
    end
    if (out_push) begin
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

  assign idle = !round_valid_q && !scan_has_q && !pick_valid_q && !out_valid_q && !skid_valid_q &&
      !write_q;

endmodule
