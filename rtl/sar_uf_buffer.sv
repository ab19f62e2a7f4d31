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

    input uf_update_t insert,

    input logic [BANKS-1:0] writeback_issue,
    input logic [BANKS-1:0] writeback_done,
    input logic [IndexWidth-1:0] writeback_done_index[BANKS],

    output logic [DEPTH-1:0] entry_valid,
    output logic [DEPTH-1:0] entry_free,
    output vertex_t entry_vertex[DEPTH],
    output uf_rec_t entry_rec[DEPTH],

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
  logic [DEPTH-1:0] match_winner;
  logic [DEPTH-1:0] match_loser;
  logic [DEPTH-1:0] place_winner;
  logic [DEPTH-1:0] place_loser;
  logic [DEPTH-1:0] issued;
  logic [DEPTH-1:0] landed;
  logic [DEPTH-1:0] next_q;
  logic [DEPTH-1:0] next_d;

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

  // first bit of a vector at or above a start mask, wrapping around
  function automatic logic [DEPTH-1:0] first_from(logic [DEPTH-1:0] vector,
                                                  logic [DEPTH-1:0] start);
    logic [DEPTH-1:0] upper;
    upper = vector & start;
    if (|upper) begin
      return upper & -upper;
    end
    return vector & -vector;
  endfunction

  // Records are placed round-robin over the free entries, so a clean entry stays for a
  // full turn of the buffer before it is given up.
  always_comb begin
    logic [DEPTH-1:0] spare;
    logic [DEPTH-1:0] start;

    for (int i = 0; i < DEPTH; i++) begin
      match_winner[i] = valid_q[i] && vertex_q[i] == insert.vertex;
      match_loser[i]  = valid_q[i] && vertex_q[i] == insert.loser;
    end

    place_winner = '0;
    place_loser = '0;
    // an entry that holds either record is never taken for the other one
    spare = free & ~match_winner & ~(insert.linked ? match_loser : '0);
    start = next_q;
    if (insert.valid) begin
      if (|match_winner) begin
        place_winner = match_winner;
      end else begin
        place_winner = first_from(spare, start);
        start = ~((place_winner << 1) - 1'b1);
      end
      spare = spare & ~place_winner;
      if (insert.linked) begin
        if (|match_loser) begin
          place_loser = match_loser;
        end else begin
          place_loser = first_from(spare, start);
          start = ~((place_loser << 1) - 1'b1);
        end
      end
    end
    next_d = start;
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
    end else begin
      next_q <= next_d;
      for (int i = 0; i < DEPTH; i++) begin
        if (place_winner[i] || place_loser[i]) begin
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
      if (place_winner[i]) begin
        vertex_q[i] <= insert.vertex;
        rec_q[i] <= insert.rec;
      end else if (place_loser[i]) begin
        vertex_q[i] <= insert.loser;
        rec_q[i] <= insert.loser_rec;
      end
    end
  end

  assign entry_valid  = valid_q;
  assign entry_free   = free;
  assign entry_vertex = vertex_q;
  assign entry_rec    = rec_q;
endmodule
