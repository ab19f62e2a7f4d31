module sar_bpd_var
  import sar_bpd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sar_bpd_slot_if.unit    slot,
    sar_bpd_c2v_if.var_lane c2v,
    sar_bpd_v2c_if.var_lane v2c,
    sar_bpd_dec_if.var_lane dec,
    sar_bpd_cfg_if.var_lane cfg
);

  // stages in cycles after issue
  localparam int unsigned StageRead = 1;
  localparam int unsigned StageMessage = LatC2v;
  localparam int unsigned StageSum = 3;
  localparam int unsigned StageWrite = 4;
  localparam int unsigned StageOut = LatV2c;

  localparam int unsigned RowWidth = Lanes * MarginalWidth;

  // store slices and the pass gap of windows under MinPassRounds rounds
  localparam int unsigned Slices = 2;
  localparam int unsigned SliceWidth = RowWidth / Slices;
  localparam int unsigned GapWidth = 4;
  localparam logic [RoundWidth-1:0] ShortTop = RoundWidth'(MinPassRounds - 1);

  typedef logic signed [StrengthWidth-1:0] strength_t;
  typedef logic signed [PriorWidth-1:0] prior_t;
  typedef logic [SideEdges-1:0] sides_t;

  slot_t stage_q[StageRead:StageOut];

  logic pass_next;
  logic follow_next;
  logic [1:0] read_cls_next;
  logic [RoundWidth-1:0] read_round_next;
  logic [GapWidth-1:0] gap_next;
  logic [GapWidth-1:0] gap_q;
  logic [Classes-1:0] read_next;
  logic [Classes-1:0] write_next;
  logic [RowWidth-1:0] bank_rdata[Classes];
  logic [RowWidth-1:0] read_row;
  logic [RowWidth-1:0] write_row;

  logic [StrengthIndexWidth-1:0] strength_offset;
  strength_t strength_rotated[Strengths];
  strength_t strength_q[Strengths];
  prior_t read_prior;
  prior_t message_prior_q;
  prior_t sum_prior_q;
  sides_t message_sides;
  sides_t write_sides;
  logic write_present;

  msg_t lane_msg[Lanes][SideEdges];
  logic [Lanes-1:0] decision;

  logic [DataQubits-1:0] flip_q[2];
  logic [Lanes-1:0] carry_q[2];
  logic [DataQubits-1:0] flip_next;
  logic [Lanes-1:0] carry_next;

  // slot pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = StageRead; stage <= StageOut; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      stage_q[StageRead] <= slot.slot;
      for (int unsigned stage = StageRead + 1; stage <= StageOut; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  // The store ports are set up one cycle ahead. Slots come in a fixed order, so the slot of this
  // cycle names the slot of the next one, and the next pass starts P - 3R cycles after the last
  // slot. Slots of iteration 0 do not use the marginals they read, so only the later ones read. A
  // read set up for a slot that is not issued, because the window ended, is harmless.
  always_comb begin
    gap_next = '0;
    if (slot.slot.round < ShortTop) begin
      gap_next = GapWidth'(ShortTop - slot.slot.round) * GapWidth'(3);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (slot.slot.valid && slot.slot.pass_last) begin
      gap_q <= gap_next;
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  assign pass_next = (slot.slot.valid && slot.slot.pass_last && slot.slot.round >= ShortTop) ||
      gap_q == GapWidth'(1);
  assign follow_next = slot.slot.valid && !slot.slot.zero &&
      !(slot.slot.cls == ClassMeas && slot.slot.top);

  always_comb begin
    if (pass_next || slot.slot.cls == ClassMeas) begin
      read_cls_next = ClassLeft;
    end else begin
      read_cls_next = slot.slot.cls + 1'b1;
    end
    if (pass_next) begin
      read_round_next = '0;
    end else begin
      read_round_next = slot.slot.round + RoundWidth'(slot.slot.cls == ClassMeas);
    end
  end

  // Variable store, one bank per class, each in slices with their own copies of the port
  // registers, so that each copy drives the macros of one slice only. The macros stay disabled
  // while rst_n is low, because the registers hold their power-up values until the first edge of
  // the reset.
  (* dont_touch = "true" *) logic [Slices-1:0] store_req_q[Classes];
  (* dont_touch = "true" *) logic [Slices-1:0] store_we_q[Classes];
  (* dont_touch = "true" *) logic [RoundWidth-1:0] store_addr_q[Classes][Slices];

  for (genvar bank = 0; bank < Classes; bank++) begin : g_bank
    assign read_next[bank]  = (pass_next || follow_next) && read_cls_next == 2'(bank);
    assign write_next[bank] = stage_q[StageWrite-1].valid && stage_q[StageWrite-1].cls == 2'(bank);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        store_req_q[bank] <= '0;
        store_we_q[bank]  <= '0;
      end else begin
        store_req_q[bank] <= {Slices{read_next[bank] || write_next[bank]}};
        store_we_q[bank]  <= {Slices{write_next[bank]}};
      end
    end

    always_ff @(posedge clk) begin
      for (int s = 0; s < Slices; s++) begin
        store_addr_q[bank][s] <= write_next[bank] ? stage_q[StageWrite-1].round : read_round_next;
      end
    end

    for (genvar s = 0; s < Slices; s++) begin : g_slice
      sar_ram_if #(
          .WIDTH(SliceWidth),
          .DEPTH(WindowRounds)
      ) port ();

      assign port.req = store_req_q[bank][s] && rst_n;
      assign port.we = store_we_q[bank][s];
      assign port.addr = store_addr_q[bank][s];
      assign port.wdata = write_row[s*SliceWidth+:SliceWidth];
      assign bank_rdata[bank][s*SliceWidth+:SliceWidth] = port.rdata;

      sar_ram_sp #(
          .WIDTH(SliceWidth),
          .DEPTH(WindowRounds)
      ) u_ram (
          .clk (clk),
          .port(port.mem)
      );
    end
  end

  always_comb begin
    unique case (stage_q[StageRead].cls)
      ClassLeft: read_row = bank_rdata[ClassLeft];
      ClassRight: read_row = bank_rdata[ClassRight];
      default: read_row = bank_rdata[ClassMeas];
    endcase
  end

  // Lane p takes entry strength_index(p, 0, 0, 0) of the table rotated by the slot's own part of
  // the index, so one rotation serves all 72 lanes. The table is rotated in the issue cycle and
  // each lane copies its entry in the read stage, for the product of the message stage.
  assign strength_offset = strength_index('0, slot.slot.cls, slot.slot.round, slot.slot.leg);

  for (genvar entry = 0; entry < Strengths; entry++) begin : g_strength
    assign strength_rotated[entry] = cfg.strength[StrengthIndexWidth'(entry)+strength_offset];
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < Strengths; entry++) begin
      strength_q[entry] <= (slot.slot.leg == '0) ? cfg.strength0 : strength_rotated[entry];
    end
  end

  // prior of the class
  assign read_prior = (stage_q[StageRead].cls == ClassMeas) ? cfg.prior_meas : cfg.prior_data;

  always_ff @(posedge clk) begin
    if (stage_q[StageRead].valid) begin
      message_prior_q <= read_prior;
    end
    if (stage_q[StageMessage].valid) begin
      sum_prior_q <= message_prior_q;
    end
  end

  // A measurement variable has two sides, and the one of the top round in a final window does
  // not exist, so it sends nothing and decides 0.
  assign message_sides = (stage_q[StageMessage].cls == ClassMeas) ? 3'b011 : 3'b111;
  assign write_present = !(stage_q[StageWrite].cls == ClassMeas && stage_q[StageWrite].top &&
                           stage_q[StageWrite].final_window);
  assign write_sides = !write_present ? 3'b000 :
      (stage_q[StageWrite].cls == ClassMeas) ? 3'b011 : 3'b111;

  // lanes
  for (genvar p = 0; p < Lanes; p++) begin : g_lane
    localparam logic [StrengthIndexWidth-1:0] Phase = strength_index(
        7'(p), ClassLeft, RoundWidth'(0), LegWidth'(0)
    );

    marginal_t write_marginal;

    sar_bpd_var_lane u_lane (
        .clk           (clk),
        .read_valid    (stage_q[StageRead].valid),
        .read_marginal (read_row[p*MarginalWidth+:MarginalWidth]),
        .read_prior    (read_prior),
        .read_strength (strength_q[Phase]),
        .message_valid (stage_q[StageMessage].valid),
        .message_c2v   (c2v.msg[p]),
        .message_sides (message_sides),
        .sum_valid     (stage_q[StageSum].valid),
        .sum_prior     (sum_prior_q),
        .sum_zero      (stage_q[StageSum].zero),
        .write_valid   (stage_q[StageWrite].valid),
        .write_sides   (write_sides),
        .write_present (write_present),
        .write_marginal(write_marginal),
        .v2c_msg       (lane_msg[p]),
        .decision      (decision[p])
    );

    assign write_row[p*MarginalWidth+:MarginalWidth] = write_marginal;
  end

  assign v2c.slot = stage_q[StageOut];
  assign v2c.msg = lane_msg;
  assign v2c.decision = decision;

  // The first slot of a pass clears its parity's copy, and its own decisions replace the old
  // left half instead of being xored into it.
  always_comb begin
    flip_next  = stage_q[StageOut].pass_first ? '0 : flip_q[stage_q[StageOut].parity];
    carry_next = stage_q[StageOut].pass_first ? '0 : carry_q[stage_q[StageOut].parity];
    if (stage_q[StageOut].commit && stage_q[StageOut].cls == ClassLeft) begin
      flip_next[Lanes-1:0] = flip_next[Lanes-1:0] ^ decision;
    end
    if (stage_q[StageOut].commit && stage_q[StageOut].cls == ClassRight) begin
      flip_next[DataQubits-1:Lanes] = flip_next[DataQubits-1:Lanes] ^ decision;
    end
    if (stage_q[StageOut].carry && stage_q[StageOut].cls == ClassMeas) begin
      carry_next = decision;
    end
  end

  // flip mask and carry, one copy per iteration parity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_q  <= '{default: '0};
      carry_q <= '{default: '0};
    end else if (stage_q[StageOut].valid) begin
      flip_q[stage_q[StageOut].parity]  <= flip_next;
      carry_q[stage_q[StageOut].parity] <= carry_next;
    end
  end

  assign dec.flip  = flip_q;
  assign dec.carry = carry_q;

endmodule
