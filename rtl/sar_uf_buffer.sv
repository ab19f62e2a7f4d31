module sar_uf_buffer
  import sar_pkg::*;
  import sar_uf_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned BANKS = 4,
    parameter int unsigned URGENT_FREE = 4,
    localparam int unsigned IndexWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1),
    localparam int unsigned BankBits = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic write_valid,
    input logic write_pair,
    input held_t write_a,
    input held_t write_b,
    input logic [DEPTH-1:0] write_a_held,
    input logic write_a_winner,
    input logic write_a_loser,
    input logic [DEPTH-1:0] write_b_held,
    input logic write_b_winner,
    input logic write_b_loser,
    input logic write_b_wins,

    input logic [BANKS-1:0] writeback_issue,
    input logic [BANKS-1:0] writeback_done,
    input logic [IndexWidth-1:0] writeback_done_index[BANKS],

    output logic [DEPTH-1:0] entry_valid,
    output logic [DEPTH-1:0] entry_free,
    output vertex_t entry_vertex[DEPTH],
    output uf_rec_t entry_rec[DEPTH],
    output logic [DEPTH-1:0] entry_root,
    output logic [DEPTH-1:0] entry_updated,
    output logic [DEPTH-1:0] entry_written,

    output logic [BANKS-1:0] writeback_request,
    output logic [IndexWidth-1:0] writeback_index[BANKS],
    output vertex_t writeback_vertex[BANKS],
    output uf_rec_t writeback_rec[BANKS],
    output logic writeback_urgent,

    output logic [CountWidth-1:0] free_count,
    output logic busy
);

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] dirty_q;
  logic [DEPTH-1:0] pending_q;
  vertex_t vertex_q[DEPTH];
  uf_rec_t rec_q[DEPTH];

  logic [DEPTH-1:0] free;
  logic [DEPTH-1:0] first_span;
  logic [DEPTH-1:0] first;
  logic [DEPTH-1:0] second_span;
  logic [DEPTH-1:0] second;
  logic [DEPTH-1:0] after_first;
  logic [DEPTH-1:0] after_second;
  logic [DEPTH-1:0] place_a;
  logic [DEPTH-1:0] place_b;
  logic [DEPTH-1:0] issued;
  logic [DEPTH-1:0] landed;
  logic [DEPTH-1:0] next_q;
  logic [DEPTH-1:0] next_d;
  logic [DEPTH-1:0] updated_q;
  logic [DEPTH-1:0] written_q;
  logic [DEPTH-1:0] loser_entry;
  logic [DEPTH-1:0] hit_a;
  logic [DEPTH-1:0] hit_b;

  // A clean entry is kept so that reads can be served from it, and is given up when a new
  // record needs room. An entry with a write in flight is never given up.
  assign free = ~valid_q | (~dirty_q & ~pending_q);

  always_comb begin
    free_count = '0;
    for (int i = 0; i < DEPTH; i++) begin
      free_count = free_count + CountWidth'(free[i]);
    end
  end

  assign writeback_urgent = free_count < CountWidth'(URGENT_FREE);
  assign busy = |(valid_q & (dirty_q | pending_q));

  // bits at and above the lowest set bit, by a prefix OR of log depth
  function automatic logic [DEPTH-1:0] at_and_above(logic [DEPTH-1:0] vector);
    logic [DEPTH-1:0] result;
    result = vector;
    for (int step = 1; step < DEPTH; step = 2 * step) begin
      result = result | (result << step);
    end
    return result;
  endfunction

  // Bits from the first bit of a vector at or above a start mask, wrapping around. The masks
  // are built by prefix OR and not by subtraction, so that synthesis cannot share one
  // subtractor between the candidates behind the late placement select.
  function automatic logic [DEPTH-1:0] span_from(logic [DEPTH-1:0] vector, logic [DEPTH-1:0] start);
    logic [DEPTH-1:0] upper;
    upper = vector & start;
    return (|upper) ? at_and_above(upper) : at_and_above(vector);
  endfunction

  // Records are placed round-robin over the free entries, so a clean entry stays for a
  // full turn of the buffer before it is given up. The record of root a goes first and that of
  // root b second, whichever of them wins a union, so that the placement does not wait for the
  // union choice. The first two free entries are found from registers, and the commit supplies
  // the entries that already hold its records. The span of each pick holds its own bit and those
  // above it, so the start mask of the next pick is read off the span without a second prefix OR.
  always_comb begin
    first_span = span_from(free, next_q);
    first = first_span & ~(first_span << 1);
    after_first = first_span << 1;
    second_span = span_from(free & ~first, after_first);
    second = second_span & ~(second_span << 1);
    after_second = second_span << 1;
  end

  // The entry of a record is the one its root held, or the entry of the previous commit's winner
  // or loser. Entries written in the previous cycle are dirty and never free, so the first free
  // entry is compared with the held masks alone.
  assign loser_entry = written_q & ~updated_q;
  assign hit_a = write_a_held | (updated_q & {DEPTH{write_a_winner}}) |
      (loser_entry & {DEPTH{write_a_loser}});
  assign hit_b = write_b_held | (updated_q & {DEPTH{write_b_winner}}) |
      (loser_entry & {DEPTH{write_b_loser}});

  always_comb begin
    logic a_new;
    logic b_new;
    logic first_is_a;
    logic first_is_b;

    // an entry that holds either record is never taken for the other one
    a_new = !(|write_a_held) && !write_a_winner && !write_a_loser;
    b_new = !(|write_b_held) && !write_b_winner && !write_b_loser;
    first_is_a = |(first & write_a_held);
    first_is_b = write_pair && |(first & write_b_held);

    place_a = '0;
    place_b = '0;
    next_d = next_q;
    if (write_valid) begin
      if (!a_new) begin
        place_a = hit_a;
      end else if (first_is_b) begin
        place_a = second;
        next_d  = after_second;
      end else begin
        place_a = first;
        next_d  = after_first;
      end
      if (write_pair) begin
        if (!b_new) begin
          place_b = hit_b;
        end else if (a_new || first_is_a) begin
          place_b = second;
          next_d  = after_second;
        end else begin
          place_b = first;
          next_d  = after_first;
        end
      end
    end
  end

  // write-back candidates, lowest entry of each bank
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      writeback_request[k] = 1'b0;
      writeback_index[k] = '0;
      writeback_vertex[k] = '0;
      writeback_rec[k] = '0;
      for (int i = DEPTH - 1; i >= 0; i--) begin
        if (valid_q[i] && dirty_q[i] && !pending_q[i] &&
            (BANKS == 1 || 32'(vertex_q[i][BankBits-1:0]) == k)) begin
          writeback_request[k] = 1'b1;
          writeback_index[k] = IndexWidth'(i);
          writeback_vertex[k] = vertex_q[i];
          writeback_rec[k] = rec_q[i];
        end
      end
    end
  end

  always_comb begin
    issued = '0;
    landed = '0;
    for (int k = 0; k < BANKS; k++) begin
      if (writeback_issue[k]) begin
        issued[writeback_index[k]] = 1'b1;
      end
      if (writeback_done[k]) begin
        landed[writeback_done_index[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q   <= '0;
      dirty_q   <= '0;
      pending_q <= '0;
      next_q    <= '1;
      updated_q <= '0;
      written_q <= '0;
    end else begin
      next_q <= next_d;
      updated_q <= write_b_wins ? place_b : place_a;
      written_q <= place_a | place_b;
      for (int i = 0; i < DEPTH; i++) begin
        if (place_a[i] || place_b[i]) begin
          valid_q[i] <= 1'b1;
          dirty_q[i] <= 1'b1;
        end else if (issued[i]) begin
          dirty_q[i] <= 1'b0;
        end
        if (issued[i]) begin
          pending_q[i] <= 1'b1;
        end else if (landed[i]) begin
          pending_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (place_a[i]) begin
        vertex_q[i] <= write_a.vertex;
        rec_q[i] <= write_a.rec;
      end else if (place_b[i]) begin
        vertex_q[i] <= write_b.vertex;
        rec_q[i] <= write_b.rec;
      end
    end
  end

  assign entry_valid  = valid_q;
  assign entry_free   = free;
  assign entry_vertex = vertex_q;
  assign entry_rec    = rec_q;

  // the entry written with the record that the commit broadcasts this cycle, and every entry
  // written with it, the loser's included
  assign entry_updated = updated_q;
  assign entry_written = written_q;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_root[i] = rec_q[i].parent == vertex_q[i];
    end
  end
endmodule
