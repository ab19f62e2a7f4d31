module sar_rfs_round_formal
  import sar_rfs_pkg::*;
#(
    parameter int unsigned CLOSE_BOUND = PendingDepth - 1,
    localparam int unsigned CountWidth = $clog2(PendingDepth + 1)
) (
    input logic clk,

    // free choices of the discriminator, the core and the decoders
    input logic pick_result,
    input qubit_t pick_qubit,
    input logic pick_bit,
    input logic pick_push,
    input types_t pick_types,
    input logic pick_final,
    input logic pick_from_data,
    input time_t pick_deadline,
    input logic pick_start,
    input logic pick_flush,
    input time_t pick_timer,
    input types_t pick_tready,
    input qubit_t pick_watched,
    input logic pick_watch_round
);

  typedef logic [CountWidth-1:0] count_t;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  sar_rfs_res_if result ();
  sar_rfs_pend_if pending ();
  sar_rfs_sent_if sent ();
  sar_rfs_cnt_if counters ();

  logic m_syn_x_tvalid;
  logic m_syn_z_tvalid;
  logic [SynWidth-1:0] m_syn_x_tdata;
  logic [SynWidth-1:0] m_syn_z_tdata;

  sar_rfs_round u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .result        (result.sink),
      .pending       (pending.round),
      .sent          (sent.round),
      .counters      (counters.round),
      .m_syn_x_tvalid(m_syn_x_tvalid),
      .m_syn_x_tready(pick_tready[TypeX]),
      .m_syn_x_tdata (m_syn_x_tdata),
      .m_syn_z_tvalid(m_syn_z_tvalid),
      .m_syn_z_tready(pick_tready[TypeZ]),
      .m_syn_z_tdata (m_syn_z_tdata)
  );

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // discriminator and core side
  time_t timer_q;
  types_t close;
  count_t queued_q[Types];
  time_t last_deadline_q[Types];
  logic stopped_q;
  logic any_queued;

  assign result.valid = pick_result;
  assign result.qubit = pick_qubit;
  assign result.bit_value = pick_bit;

  assign pending.push = pick_push;
  assign pending.types = pick_types;
  assign pending.final_round = pick_final;
  assign pending.from_data = pick_from_data;
  assign pending.deadline = pick_deadline;
  assign pending.start = pick_start;
  assign pending.flush = pick_flush;
  assign pending.timer = timer_q;

  assign close = u_dut.close;
  assign any_queued = queued_q[TypeX] != '0 || queued_q[TypeZ] != '0;

  // ROUNDs not yet closed, and the last deadline of each type
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < Types; t++) begin
      if (!rst_n || pending.flush) begin
        queued_q[t] <= '0;
      end else begin
        queued_q[t] <= queued_q[t] + count_t'(pending.push && pending.types[t]) -
            count_t'(close[t]);
      end
      if (pending.push && pending.types[t]) begin
        last_deadline_q[t] <= pending.deadline;
      end
    end
  end

  // The timer counts while a ROUND is pending or pushed and is free otherwise. A flush stops the
  // core, which then pushes nothing until the next start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q   <= pick_timer;
      stopped_q <= 1'b1;
    end else begin
      if (any_queued || pending.push) begin
        timer_q <= timer_q + 1'b1;
      end else begin
        timer_q <= pick_timer;
      end
      if (pending.start) begin
        stopped_q <= 1'b0;
      end else if (pending.flush) begin
        stopped_q <= 1'b1;
      end
    end
  end

  // core and discriminator contract
  time_t ahead;
  time_t step[Types];

  assign ahead = pending.deadline - pending.timer;

  always_comb begin
    for (int unsigned t = 0; t < Types; t++) begin
      step[t] = pending.deadline - last_deadline_q[t];
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!result.valid || 32'(result.qubit) < Qubits);
      assume (!pending.push || (pending.types != '0 && (pending.types & ~pending.room) == '0));
      assume (!pending.push || (ahead >= time_t'(Lead) && ahead <= time_t'(Horizon)));
      for (int unsigned t = 0; t < Types; t++) begin
        assume (!pending.push || !pending.types[t] || queued_q[t] == '0 ||
                step[t] <= time_t'(Horizon));
      end
      assume (!pending.push || (!stopped_q && !pending.start && !pending.flush));
      assume (!pending.start || (!any_queued && !pending.flush));
    end else begin
      assume (!pending.push && !pending.start && !pending.flush);
    end
  end

  // watched qubit, any of the 337
  qubit_t watched_q;
  logic watched_data;
  logic [Types-1:0] watched_type;
  logic [CheckWidth-1:0] watched_check;
  logic hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_q <= pick_watched;
    end
  end

  assign watched_data = 32'(watched_q) < DataQubits;
  assign watched_type[TypeX] = 32'(watched_q) >= XCheckBase && 32'(watched_q) < ZCheckBase;
  assign watched_type[TypeZ] = 32'(watched_q) >= ZCheckBase && 32'(watched_q) < Qubits;
  assign watched_check = watched_type[TypeZ] ? CheckWidth'(32'(watched_q) - ZCheckBase) :
      CheckWidth'(32'(watched_q) - XCheckBase);
  assign hit = rst_n && result.valid && result.qubit == watched_q;

  always_comb begin
    if (rst_n) begin
      assume (32'(watched_q) < Qubits);
    end
  end

  // its last result, waiting for the round it lands in
  logic waiting_q;
  logic value_q;
  logic previous_q;
  logic type_close;
  logic check_close;
  logic data_close;
  logic round_bit;
  logic received;
  logic held_bit;
  logic landing;
  logic empty_close;

  assign type_close = (close & watched_type) != '0;
  assign check_close = (close & ~u_dut.close_from_data & watched_type) != '0;
  assign data_close = u_dut.close_from_data != '0 && watched_data;
  assign round_bit = watched_type[TypeZ] ? u_dut.g_type[TypeZ].round[watched_check] :
      u_dut.g_type[TypeX].round[watched_check];
  assign received = watched_data ? u_dut.data_mask_q[watched_q] :
      watched_type[TypeZ] ? u_dut.g_type[TypeZ].mask_q[watched_check] :
      u_dut.g_type[TypeX].mask_q[watched_check];
  assign held_bit = watched_data ? u_dut.data_bits_q[watched_q] : round_bit;
  assign landing = waiting_q && (check_close || data_close);
  assign empty_close = !waiting_q && (check_close || data_close);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q  <= 1'b0;
      previous_q <= 1'b0;
    end else begin
      if (hit) begin
        waiting_q <= 1'b1;
        value_q   <= result.bit_value;
      end else if (pending.start || check_close || data_close) begin
        waiting_q <= 1'b0;
      end
      if (pending.start) begin
        previous_q <= 1'b0;
      end else if (type_close) begin
        previous_q <= !(watched_type[TypeZ] ? u_dut.g_type[TypeZ].head_final :
            u_dut.g_type[TypeX].head_final) && round_bit;
      end
    end
  end

  // every pending ROUND and where the watched one stands in each list
  logic round_valid_q;
  types_t round_types_q;
  time_t round_deadline_q;
  count_t round_ahead_q[Types];
  types_t round_closes;
  types_t round_late;
  types_t stray_close;
  types_t room_wrong;
  time_t past_deadline;

  assign past_deadline = timer_q - round_deadline_q;

  always_comb begin
    for (int unsigned t = 0; t < Types; t++) begin
      round_closes[t] = round_valid_q && round_types_q[t] && close[t] && round_ahead_q[t] == '0;
      round_late[t] = round_valid_q && round_types_q[t] && !round_closes[t] &&
          !past_deadline[TimeWidth-1] && past_deadline >= time_t'(CLOSE_BOUND);
      stray_close[t] = close[t] && queued_q[t] == '0;
      room_wrong[t] = pending.room[t] != (32'(queued_q[t]) < PendingDepth);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pending.flush) begin
      round_valid_q <= 1'b0;
    end else if (pending.push && !round_valid_q && pick_watch_round) begin
      round_valid_q <= 1'b1;
      round_types_q <= pending.types;
      round_deadline_q <= pending.deadline;
      for (int unsigned t = 0; t < Types; t++) begin
        round_ahead_q[t] <= queued_q[t] - count_t'(close[t]);
      end
    end else if (round_valid_q) begin
      round_types_q <= round_types_q & ~round_closes;
      if ((round_types_q & ~round_closes) == '0) begin
        round_valid_q <= 1'b0;
      end
      for (int unsigned t = 0; t < Types; t++) begin
        if (close[t] && round_ahead_q[t] != '0) begin
          round_ahead_q[t] <= round_ahead_q[t] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      f_result_lands : assert (!landing || (received && held_bit == value_q));
      f_lands_once : assert (!empty_close || !received);
      f_previous_kept : assert (!(empty_close && check_close) || round_bit == previous_q);
      f_duplicate_counted : assert (!(hit && waiting_q && !pending.start &&
                                      !check_close && !data_close) || counters.duplicate);
      f_closes_by_deadline : assert (round_late == '0);
      f_no_stray_close : assert (stray_close == '0);
      f_room : assert (room_wrong == '0);
      f_idle : assert (pending.idle == !any_queued);
    end
  end

  // Invariants that close the induction: the pending lists hold exactly the open ROUNDs in
  // deadline order, entry i at most PendingDepth - 1 - i cycles past its deadline, and the open
  // round holds the watched result.
  for (genvar t = 0; t < Types; t++) begin : g_type
    logic [CountWidth-1:0] count;
    time_t past[PendingDepth];
    time_t gap[PendingDepth];
    logic [PendingDepth-1:0] list_wrong;

    assign count = u_dut.g_type[t].u_pending.count_q;

    always_comb begin
      for (int unsigned i = 0; i < PendingDepth; i++) begin
        past[i] = timer_q - u_dut.g_type[t].u_pending.entry_q[i].deadline;
        gap[i] = u_dut.g_type[t].u_pending.entry_q[i].deadline -
            u_dut.g_type[t].u_pending.entry_q[(i+PendingDepth-1)%PendingDepth].deadline;
        list_wrong[i] = i < 32'(count) && (
            (!past[i][TimeWidth-1] && 32'(past[i]) > PendingDepth - 1 - i) ||
            (past[i][TimeWidth-1] && -past[i] > time_t'(Horizon)) ||
            (i > 0 && gap[i] > time_t'(Horizon)));
      end
    end

    always_comb begin
      if (rst_n) begin
        f_queued : assert (queued_q[t] == count);
        f_list : assert (list_wrong == '0);
        f_last : assert (count == '0 || last_deadline_q[t] ==
                         u_dut.g_type[t].u_pending.entry_q[count-1'b1].deadline);
        f_watched_place : assert (!(round_valid_q && round_types_q[t]) ||
                                  (round_ahead_q[t] < count &&
                                   u_dut.g_type[t].u_pending.entry_q[round_ahead_q[t]].deadline ==
                                   round_deadline_q));
      end
    end
  end

  logic stored_bit;
  logic stored_previous;

  assign stored_bit = watched_data ? u_dut.data_bits_q[watched_q] :
      watched_type[TypeZ] ? u_dut.g_type[TypeZ].bits_q[watched_check] :
      u_dut.g_type[TypeX].bits_q[watched_check];
  assign stored_previous = watched_type[TypeZ] ? u_dut.g_type[TypeZ].previous_q[watched_check] :
      u_dut.g_type[TypeX].previous_q[watched_check];

  always_comb begin
    if (rst_n) begin
      f_open_round : assert (received == waiting_q && (!waiting_q || stored_bit == value_q));
      f_previous : assert (watched_data || stored_previous == previous_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_closes_at_bound : cover (round_closes != '0 && past_deadline == time_t'(CLOSE_BOUND));
      c_check_lands : cover (landing && check_close);
      c_data_lands : cover (landing && data_close);
    end
  end
endmodule
