module sar_ingest
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [BeatWidth-1:0] s_axis_tdata,

    sar_win_if.ingest   win,
    sar_ctrl_if.ingest  ctrl,
    sar_defect_if.src   defects,
    sar_seedrd_if.store seeds,
    sar_carry_if.sink   carry,
    sar_csr_if.ingest   csr
);

  localparam int unsigned SlotIndexWidth = 2;
  localparam int unsigned PosWidth = 4;
  localparam logic [PosWidth-1:0] LastPos = PosWidth'(HalfRounds - 1);
  localparam logic [PosWidth-1:0] FullFill = PosWidth'(HalfRounds);
  localparam logic [SlotIndexWidth-1:0] LastSlot = SlotIndexWidth'(SlotCount - 1);
  localparam round_t OpenLastRound = round_t'(WindowRounds - 1);

  typedef logic [SlotIndexWidth-1:0] slot_t;
  typedef logic [PosWidth-1:0] pos_t;

  typedef enum logic [1:0] {
    RUN_RESYNC = 2'd0,
    RUN_IDLE   = 2'd1,
    RUN_OPEN   = 2'd2
  } run_state_e;

  function automatic slot_t slot_next(slot_t s);
    return (s == LastSlot) ? '0 : s + 1'b1;
  endfunction

  function automatic slot_t slot_prev(slot_t s);
    return (s == '0) ? LastSlot : s - 1'b1;
  endfunction

  // beat waiting for its decision
  logic                         beat_valid_q;
  logic                         beat_new_q;
  check_mask_t                  beat_meas_q;
  logic                         beat_final_q;
  round_index_t                 beat_index_q;
  round_index_t                 beat_next_q;
  logic                         beat_expected_q;
  logic                         beat_zero_q;

  // run state
  run_state_e                   state_q;
  run_state_e                   state_d;
  round_index_t                 expected_q;
  check_mask_t                  prev_q;
  pos_t                         pos_q;
  slot_t                        cur_slot_q;

  // slots
  check_mask_t                  slot_data_q     [SlotCount] [HalfRounds];
  round_index_t                 first_index_q   [SlotCount];
  pos_t                         filled_q        [SlotCount];
  logic         [SlotCount-1:0] run_first_q;
  logic         [SlotCount-1:0] final_in_q;
  logic         [SlotCount-1:0] run_end_q;
  logic         [SlotCount-1:0] closing_q;
  slot_t                        head_q;
  logic         [          1:0] count_q;

  // window at the head slot
  slot_t                        second;
  logic                         has_second;
  logic                         head_final;
  logic                         head_closing;
  logic                         head_ready;
  logic         [          4:0] head_total;
  logic                         window_open;
  logic                         win_open_q;

  // beat decision
  logic                         start_run;
  logic                         continue_run;
  logic                         drop;
  logic                         seq_error;
  logic                         close_run;
  logic                         slot_free;
  logic                         beat_wait;
  logic                         accept;
  logic                         alloc;
  slot_t                        tail;
  slot_t                        write_slot;
  pos_t                         write_pos;
  check_mask_t                  event_bits;
  slot_t                        closing_slot;
  logic                         closing_at_last;
  logic         [          1:0] release_count;

  // carry
  logic                         carry_valid_q;
  check_mask_t                  carry_q;

  // extraction
  logic                         ext_active_q;
  logic                         ext_half_q;
  pos_t                         ext_pos_q;
  round_t                       ext_round_q;
  check_mask_t                  ext_carry_q;
  logic                         ext_avail;
  slot_t                        ext_slot;
  logic                         ext_ready;
  logic                         ext_idle;
  logic                         ext_flush;

  logic                         dropped_q;
  logic                         seq_err_q;

  // port
  assign s_axis_tready = rst_n && !beat_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_new_q <= 1'b0;
    end else begin
      beat_new_q <= s_axis_tvalid && s_axis_tready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      beat_valid_q <= 1'b1;
    end else if (!beat_wait) begin
      beat_valid_q <= 1'b0;
    end
  end

  // the index check runs as the beat is taken, against the index expected after the beat ahead
  always_ff @(posedge clk) begin
    if (s_axis_tvalid && s_axis_tready) begin
      beat_meas_q <= s_axis_tdata[Checks-1:0];
      beat_final_q <= s_axis_tdata[BeatFinalBit];
      beat_index_q <= s_axis_tdata[BeatIndexLsb+:RoundIndexWidth];
      beat_next_q <= s_axis_tdata[BeatIndexLsb+:RoundIndexWidth] + 1'b1;
      beat_zero_q <= s_axis_tdata[BeatIndexLsb+:RoundIndexWidth] == '0;
      beat_expected_q <= s_axis_tdata[BeatIndexLsb+:RoundIndexWidth] ==
          (accept ? beat_next_q : expected_q);
    end
  end

  // beat decision
  always_comb begin
    start_run = 1'b0;
    continue_run = 1'b0;
    drop = 1'b0;
    seq_error = 1'b0;
    close_run = 1'b0;
    if (beat_valid_q) begin
      case (state_q)
        RUN_OPEN: begin
          if (beat_expected_q) begin
            continue_run = 1'b1;
          end else begin
            seq_error = 1'b1;
            close_run = 1'b1;
            start_run = beat_zero_q;
            drop = !beat_zero_q;
          end
        end
        RUN_IDLE: begin
          start_run = beat_zero_q;
          drop = !beat_zero_q;
          seq_error = !beat_zero_q;
        end
        default: begin
          start_run = beat_zero_q;
          drop = !beat_zero_q;
        end
      endcase
    end
  end

  always_comb begin
    case (count_q)
      2'd1: tail = slot_next(head_q);
      2'd2: tail = slot_prev(head_q);
      default: tail = head_q;
    endcase
  end
  assign slot_free = (count_q != 2'(SlotCount)) || win.win_end;
  assign alloc = start_run || (continue_run && pos_q == '0);
  assign beat_wait = alloc && !slot_free;
  assign accept = (start_run || continue_run) && !beat_wait;

  assign write_slot = alloc ? tail : cur_slot_q;
  assign write_pos = start_run ? '0 : pos_q;
  assign event_bits = start_run ? beat_meas_q : beat_meas_q ^ prev_q;

  always_comb begin
    state_d = state_q;
    if (accept) begin
      state_d = beat_final_q ? RUN_IDLE : RUN_OPEN;
    end else if (close_run) begin
      state_d = RUN_IDLE;
    end
    // the final-round flag of a breaking beat does not end the resync that it starts
    if (drop) begin
      state_d = (state_q == RUN_RESYNC && beat_final_q) ? RUN_IDLE : RUN_RESYNC;
    end
  end

  // the first window of the run that is not ready closes it
  assign closing_at_last = run_first_q[cur_slot_q] || filled_q[cur_slot_q] == FullFill;
  assign closing_slot = closing_at_last ? cur_slot_q : slot_prev(cur_slot_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RUN_RESYNC;
      expected_q <= '0;
      pos_q <= '0;
      cur_slot_q <= '0;
    end else begin
      state_q <= state_d;
      if (accept) begin
        expected_q <= beat_next_q;
        pos_q <= (write_pos == LastPos) ? '0 : write_pos + 1'b1;
        cur_slot_q <= write_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      prev_q <= beat_meas_q;
      slot_data_q[write_slot][write_pos] <= event_bits;
    end
    if (accept && alloc) begin
      first_index_q[write_slot] <= beat_index_q;
    end
  end

  // slot accounting
  always_comb begin
    release_count = 2'd0;
    if (win.win_end) begin
      release_count = ((head_final || head_closing) && !run_end_q[head_q]) ? 2'd2 : 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      count_q <= '0;
      run_first_q <= '0;
      final_in_q <= '0;
      run_end_q <= '0;
      closing_q <= '0;
      for (int unsigned s = 0; s < SlotCount; s++) begin
        filled_q[s] <= '0;
      end
    end else begin
      if (release_count == 2'd2) begin
        head_q <= slot_next(slot_next(head_q));
      end else if (release_count == 2'd1) begin
        head_q <= slot_next(head_q);
      end
      count_q <= count_q - release_count + 2'(accept && alloc);

      if (close_run) begin
        run_end_q[cur_slot_q]   <= 1'b1;
        closing_q[closing_slot] <= 1'b1;
      end

      if (accept) begin
        if (alloc) begin
          filled_q[write_slot] <= 4'd1;
          run_first_q[write_slot] <= start_run;
          closing_q[write_slot] <= 1'b0;
          final_in_q[write_slot] <= beat_final_q;
          run_end_q[write_slot] <= beat_final_q;
        end else begin
          filled_q[write_slot] <= filled_q[write_slot] + 1'b1;
          if (beat_final_q) begin
            final_in_q[write_slot] <= 1'b1;
            run_end_q[write_slot]  <= 1'b1;
          end
        end
      end
    end
  end

  // window at the head slot
  assign second = slot_next(head_q);
  assign has_second = count_q >= 2'd2 && !run_end_q[head_q];
  assign head_final = final_in_q[head_q] || (has_second && final_in_q[second]);
  assign head_closing = closing_q[head_q];
  assign head_ready = head_closing || head_final || (has_second && filled_q[second] == FullFill);
  assign head_total = 5'(filled_q[head_q]) + (has_second ? 5'(filled_q[second]) : 5'd0);

  assign window_open = win_open_q || ctrl.open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_open_q <= 1'b0;
    end else if (win.win_end) begin
      win_open_q <= 1'b0;
    end else if (ctrl.open) begin
      win_open_q <= 1'b1;
    end
  end

  // a sequence error holds back an opening for the cycle in which it marks the closing window
  assign win.open_req = count_q != 2'd0 && !close_run;
  assign win.open_closing = head_closing;
  assign win.first_round = first_index_q[head_q];
  assign win.win_ready = head_ready;
  assign win.win_final = head_final;
  assign win.win_rounds = (head_final || head_closing) ? head_total : 5'(HalfRounds);
  assign win.seq_close = close_run && closing_slot == head_q && window_open && !win.win_end;
  // latency counts from the port, so a beat that waits for a slot is stamped as it is taken
  assign win.last_round_seen = beat_new_q && (start_run || continue_run) && (beat_final_q ||
      (continue_run && pos_q == LastPos && !run_first_q[cur_slot_q]));

  assign ctrl.top_open = !head_final;
  assign ctrl.last_round = head_final ? round_t'(head_total - 5'd1) : OpenLastRound;

  // carry for the next window of the run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_valid_q <= 1'b0;
    end else if (carry.valid) begin
      carry_valid_q <= 1'b1;
    end else if (ctrl.open) begin
      carry_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (carry.valid) begin
      carry_q <= carry.mask;
    end
  end

  // extraction of the open window, rounds already held first
  assign ext_slot = ext_half_q ? second : head_q;
  assign ext_avail = ext_active_q && (ext_half_q ? (has_second && ext_pos_q < filled_q[second]) :
      (ext_pos_q < filled_q[head_q]));
  assign ext_flush = ctrl.open || ctrl.abort || ctrl.clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ext_active_q <= 1'b0;
      ext_half_q <= 1'b0;
      ext_pos_q <= '0;
      ext_round_q <= '0;
    end else if (ctrl.open) begin
      ext_active_q <= !head_closing && !win.seq_close;
      ext_half_q <= 1'b0;
      ext_pos_q <= '0;
      ext_round_q <= '0;
    end else if (ctrl.abort || ctrl.clear || win.win_end || win.seq_close) begin
      ext_active_q <= 1'b0;
    end else if (ext_avail && ext_ready) begin
      ext_round_q <= ext_round_q + 1'b1;
      if (!ext_half_q && ext_pos_q == LastPos) begin
        ext_half_q <= 1'b1;
        ext_pos_q  <= '0;
      end else begin
        ext_pos_q <= ext_pos_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl.open) begin
      ext_carry_q <= (carry_valid_q && !run_first_q[head_q]) ? carry_q : '0;
    end
  end

  sar_ingest_extract u_extract (
      .clk(clk),
      .rst_n(rst_n),
      .flush(ext_flush),
      .round_valid(ext_avail && !ext_flush),
      .round_ready(ext_ready),
      .round_mask(slot_data_q[ext_slot][ext_pos_q] ^ ((ext_round_q == '0) ? ext_carry_q : '0)),
      .round_local(ext_round_q),
      .defects(defects),
      .seeds(seeds),
      .fail_defect(ctrl.fail_defect),
      .idle(ext_idle)
  );

  assign ctrl.extract_done = ext_active_q && head_ready && !ext_avail && ext_idle;

  // status and events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
      seq_err_q <= 1'b0;
    end else begin
      dropped_q <= drop;
      seq_err_q <= seq_error;
    end
  end

  assign csr.resync = state_q == RUN_RESYNC;
  assign csr.run_open = state_q == RUN_OPEN;
  assign csr.slots_held = count_q;
  assign csr.dropped = dropped_q;
  assign csr.seq_err = seq_err_q;

endmodule
