module sar_rfs_round_queue_formal
  import sar_rfs_pkg::*;
#(
    localparam int unsigned CountWidth = $clog2(RoundQueueDepth + 1),
    localparam int unsigned ReservedWidth = SynIndexLsb - SynFinalBit - 1
) (
    input logic clk,

    // free choices of the discriminator, the core and the decoders
    input logic   pick_result,
    input qubit_t pick_qubit,
    input logic   pick_bit,
    input logic   pick_push,
    input types_t pick_types,
    input logic   pick_final,
    input logic   pick_from_data,
    input time_t  pick_deadline,
    input logic   pick_start,
    input logic   pick_flush,
    input time_t  pick_timer,
    input types_t pick_tready,
    input types_t pick_watch
);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [RoundIndexWidth-1:0] index_t;
  typedef logic [SynWidth-1:0] beat_t;

  typedef struct packed {
    index_t      index;
    logic        final_round;
    round_bits_t round;
  } entry_t;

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

  // Every input is free. The queues see only closes, and the properties hold for any sequence of
  // them, so the contract of the round harness is left out.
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
  assign pending.timer = pick_timer;

  always_comb begin
    if (!rst_n) begin
      assume (!pending.push && !pending.start && !pending.flush);
    end
  end

  types_t tvalid;
  beat_t  tdata  [Types];

  assign tvalid = {m_syn_z_tvalid, m_syn_x_tvalid};
  assign tdata[TypeX] = m_syn_x_tdata;
  assign tdata[TypeZ] = m_syn_z_tdata;

  for (genvar t = 0; t < Types; t++) begin : g_type
    logic   close;
    logic   take;
    logic   dropped;
    beat_t  beat;

    // rounds held, the index of the run and the beat of a closing round
    count_t held_q;
    index_t index_q;

    assign close = u_dut.close[t];
    assign take = tvalid[t] && pick_tready[t];
    assign dropped = close && 32'(held_q) == RoundQueueDepth;
    assign beat = {index_q, ReservedWidth'(0), u_dut.g_type[t].head_final, u_dut.g_type[t].round};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q <= '0;
      end else begin
        held_q <= held_q - count_t'(take) + count_t'(close && !dropped);
      end
      if (!rst_n || pending.start) begin
        index_q <= '0;
      end else if (close) begin
        index_q <= u_dut.g_type[t].head_final ? '0 : index_q + 1'b1;
      end
    end

    // watched round, chosen freely among those closed into the queue
    logic   watch;
    logic   leaves;
    logic   watched_q;
    beat_t  watched_beat_q;
    count_t ahead_q;
    logic   seen_full_q;

    assign watch  = close && !dropped && !watched_q && pick_watch[t];
    assign leaves = watched_q && ahead_q == '0 && take;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watched_q <= 1'b0;
      end else if (watch) begin
        watched_q <= 1'b1;
        watched_beat_q <= beat;
        ahead_q <= held_q - count_t'(take);
        seen_full_q <= 1'b0;
      end else if (watched_q) begin
        if (leaves) begin
          watched_q <= 1'b0;
        end
        if (take && ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end
        if (32'(held_q) == RoundQueueDepth) begin
          seen_full_q <= 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        f_drop_full : assert (u_dut.drop[t] == dropped && sent.overrun[t] == dropped);
        f_valid_held : assert (tvalid[t] == (held_q != '0));
        f_watched_head :
        assert (!(watched_q && ahead_q == '0) || (tvalid[t] && tdata[t] == watched_beat_q));
      end
    end

    // invariants
    entry_t watched_entry;

    assign watched_entry = '{
            index: watched_beat_q[SynIndexLsb+:RoundIndexWidth],
            final_round: watched_beat_q[SynFinalBit],
            round: watched_beat_q[Checks-1:0]
        };

    always_comb begin
      if (rst_n) begin
        f_held :
        assert (u_dut.g_type[t].u_queue.count_q == held_q && 32'(held_q) <= RoundQueueDepth);
        f_index : assert (u_dut.g_type[t].index_q == index_q);
        f_watched_place :
        assert (!watched_q || (ahead_q < held_q &&
                                  u_dut.g_type[t].u_queue.entry_q[ahead_q] == watched_entry &&
                                  watched_beat_q[SynIndexLsb-1:SynFinalBit+1] == '0));
      end
    end

    always_comb begin
      if (rst_n) begin
        c_full : cover (32'(held_q) == RoundQueueDepth);
        c_drop_at_take : cover (dropped && take);
        c_leaves_after_full : cover (leaves && (seen_full_q || 32'(held_q) == RoundQueueDepth));
      end
    end
  end
endmodule
