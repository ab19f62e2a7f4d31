module sar_commit
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sar_ctrl_if.commit ctrl,
    sar_corr_if.sink corr,
    sar_carry_if.src carry,
    sar_csr_if.commit csr,

    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [RecordWidth-1:0] m_axis_tdata,
    output logic m_axis_tlast
);

  localparam round_t CommitLastRound = round_t'(HalfRounds - 1);
  localparam int unsigned QubitWidth = $clog2(Qubits);

  typedef logic [$clog2(QueueDepth+1)-1:0] count_t;
  typedef logic [$clog2(QueueDepth)-1:0] slot_t;

  // edge decode
  edge_ref_t edge_in;
  coord_t upper;
  logic upper_boundary;
  logic committed;
  logic flip_hit;
  logic [QubitWidth-1:0] flip_qubit;
  logic carry_hit;
  logic [CheckWidth-1:0] carry_check;

  // accumulators
  qubit_mask_t flips;
  check_mask_t carry_acc;

  // record build
  logic build;
  record_t pending;
  logic pending_timed;
  record_t built;
  qubit_mask_t built_flips;
  logic observable;

  // output queue
  record_t queue_rec[QueueDepth];
  logic [QueueDepth-1:0] queue_timed;
  slot_t queue_head;
  slot_t queue_tail;
  count_t queue_count;
  logic push;
  logic pop;

  // commit region, flips and carry of one edge
  assign edge_in = corr.edge_ref;
  always_comb begin
    upper = edge_upper(edge_in, ctrl.last_round, ctrl.top_open, upper_boundary);
  end
  assign committed = edge_in.round <= CommitLastRound || !ctrl.top_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_hit  <= 1'b0;
      carry_hit <= 1'b0;
    end else begin
      flip_hit <= corr.valid && edge_has_qubit(edge_in) && committed;
      carry_hit <= corr.valid && ctrl.top_open && edge_in.round == CommitLastRound &&
          edge_in.kind != EDGE_SPACE && !upper_boundary;
    end
    flip_qubit  <= edge_qubit(edge_in);
    carry_check <= check_index(upper.row, upper.slot);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear || ctrl.open || build) begin
      flips <= '0;
      carry_acc <= '0;
    end else begin
      if (flip_hit) begin
        flips[flip_qubit] <= !flips[flip_qubit];
      end
      if (carry_hit) begin
        carry_acc[carry_check] <= !carry_acc[carry_check];
      end
    end
  end

  // Latch the request and build one cycle later, so that an edge still in the decode stage
  // lands first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build <= 1'b0;
    end else begin
      build <= ctrl.commit_req;
    end
    if (ctrl.commit_req) begin
      pending <= '{
          reserved: '0,
          rounds: ctrl.rec_rounds,
          first_round: ctrl.rec_first_round,
          generation: ctrl.rec_generation,
          last: ctrl.rec_last,
          final_window: ctrl.rec_final,
          cause: ctrl.rec_failed ? ctrl.rec_cause : CAUSE_NONE,
          failed: ctrl.rec_failed,
          observable: 1'b0,
          flips: '0
      };
      pending_timed <= ctrl.rec_timed;
    end
  end

  assign built_flips = pending.failed ? '0 : flips;

  always_comb begin
    observable = 1'b0;
    for (int unsigned r = 0; r < QubitRows; r++) begin
      observable = observable ^ built_flips[r*QubitCols];
    end
  end

  always_comb begin
    built = pending;
    built.flips = built_flips;
    built.observable = observable;
  end

  // handshakes back to sequencing and ingest
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.commit_done <= 1'b0;
      carry.valid <= 1'b0;
    end else begin
      ctrl.commit_done <= build;
      carry.valid <= build && !pending.failed && !pending.final_window;
    end
    if (build) begin
      carry.mask <= carry_acc;
    end
  end

  // two-record output queue
  assign push = build;
  assign pop  = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (push) begin
        queue_rec[queue_tail] <= built;
        queue_timed[queue_tail] <= pending_timed;
        queue_tail <= queue_tail + 1'b1;
      end
      if (pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + count_t'(push) - count_t'(pop);
    end
  end

  // no transfer completes while the queue is held in reset
  assign m_axis_tvalid = rst_n && queue_count != '0;
  assign m_axis_tdata = queue_rec[queue_head];
  // the queue storage has no reset, so tlast is held low with tvalid to keep it known
  assign m_axis_tlast = m_axis_tvalid && queue_rec[queue_head].last;

  assign ctrl.queue_count = queue_count;
  assign csr.queued = queue_count;
  assign csr.rec_taken = pop;
  assign csr.rec_failed = queue_rec[queue_head].failed;
  assign csr.rec_cause = queue_rec[queue_head].cause;
  assign csr.rec_timed = queue_timed[queue_head];

endmodule
