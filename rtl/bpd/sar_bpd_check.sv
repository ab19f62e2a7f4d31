module sar_bpd_check
  import sar_bpd_pkg::*;
#(
    parameter int unsigned CheckType = CheckX
) (
    input logic clk,
    input logic rst_n,

    sar_bpd_slot_if.unit  slot,
    sar_bpd_c2v_if.check  c2v,
    sar_bpd_v2c_if.check  v2c,
    sar_bpd_pass_if.check pass,
    sar_bpd_det_if.check  det,
    sar_bpd_cfg_if.check  cfg
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Stages = LatRowDone;

  // compressed detector state
  typedef struct packed {
    logic [MagWidth-1:0]      min1;
    logic [MagWidth-1:0]      min2;
    logic [EdgeWidth-1:0]     min_edge;
    logic                     sign_product;
    logic [DetectorEdges-1:0] signs;
  } state_t;

  typedef state_t [Positions-1:0] row_t;
  typedef logic [SideEdges-1:0][MagWidth-1:0] port_magnitude_t;

  localparam int unsigned RowWidth = $bits(row_t);

  // store slices and the pass gap of windows under MinPassRounds rounds
  localparam int unsigned Slices = 3;
  localparam int unsigned SlicePositions = Positions / Slices;
  localparam int unsigned SliceWidth = RowWidth / Slices;
  localparam int unsigned GapWidth = 4;

  // node groups with their own copies of the update controls
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupNodes = Positions / Groups;
  localparam logic [RoundWidth-1:0] ShortTop = RoundWidth'(MinPassRounds - 1);

  function automatic msg_t message(state_t state, logic [EdgeWidth-1:0] edge_index);
    logic [MagWidth-1:0] magnitude;
    msg_t value;
    magnitude = (state.min_edge == edge_index) ? state.min2 : state.min1;
    value = msg_t'({1'b0, magnitude});
    return (state.sign_product ^ state.signs[edge_index]) ? -value : value;
  endfunction

  function automatic logic [MagWidth-1:0] normalize(logic [MagWidth-1:0] magnitude,
                                                    logic [AlphaWidth-1:0] alpha);
    logic [AlphaWidth+MagWidth-1:0] scaled;
    scaled = (AlphaWidth + MagWidth)'(alpha) * (AlphaWidth + MagWidth)'(magnitude) +
        (AlphaWidth + MagWidth)'(4);
    return scaled[AlphaWidth+MagWidth-1] ? MagWidth'(MsgMax) : scaled[MagWidth+2:3];
  endfunction

  // slot pipeline
  slot_t delay_q[Stages];
  slot_t message_slot;
  slot_t ahead_slot;
  slot_t request_slot;
  slot_t arrive_slot;
  slot_t finish_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < Stages; d++) begin
        delay_q[d] <= '0;
      end
    end else begin
      delay_q[0] <= slot.slot;
      for (int d = 1; d < Stages; d++) begin
        delay_q[d] <= delay_q[d-1];
      end
    end
  end

  assign message_slot = delay_q[0];
  assign ahead_slot   = delay_q[LatV2c-4];
  assign request_slot = delay_q[LatV2c-2];
  assign arrive_slot  = delay_q[LatV2c-1];
  assign finish_slot  = delay_q[LatRowDone-1];

  // check store
  logic write_req;
  logic write_next;
  logic pass_next;
  logic read_next;
  logic [RoundWidth-1:0] read_round_next;
  logic [GapWidth-1:0] gap_next;
  logic [GapWidth-1:0] gap_q;
  row_t write_row;
  row_t read_row;

  // Each slice has its own copy of the port registers, so that each copy drives the macros of
  // one slice only. The copies are equal and must stay apart in synthesis. The macros stay
  // disabled while rst_n is low, because the registers hold their power-up values until the
  // first edge of the reset.
  (* dont_touch = "true" *) logic [Slices-1:0] store_req_q;
  (* dont_touch = "true" *) logic [Slices-1:0] store_we_q;
  (* dont_touch = "true" *) logic [RoundWidth-1:0] store_addr_q[Slices];

  assign write_req  = finish_slot.valid && finish_slot.cls == ClassMeas;
  assign write_next = arrive_slot.valid && arrive_slot.cls == ClassMeas;

  // The port is set up one cycle ahead. Slots come in a fixed order, so the slot of this cycle
  // names the read of the next one: a left slot and a measurement slot below the top are
  // followed by reads of row t + 1, and the next pass reads row 0 P - 3R cycles after the last
  // slot. A read set up for a slot that is not issued, because the window ended, is harmless.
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
  assign read_next = pass_next || (slot.slot.valid && !slot.slot.zero && !slot.slot.top &&
                                   slot.slot.cls != ClassRight);
  assign read_round_next = pass_next ? '0 : slot.slot.round + 1'b1;

  // the write of a completed row goes first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_req_q <= '0;
      store_we_q  <= '0;
    end else begin
      store_req_q <= {Slices{read_next || write_next}};
      store_we_q  <= {Slices{write_next}};
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Slices; s++) begin
      store_addr_q[s] <= write_next ? arrive_slot.round : read_round_next;
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : g_slice
    sar_ram_if #(
        .WIDTH(SliceWidth),
        .DEPTH(WindowRounds)
    ) port ();

    assign port.req = store_req_q[s] && rst_n;
    assign port.we = store_we_q[s];
    assign port.addr = store_addr_q[s];
    assign port.wdata = write_row[s*SlicePositions+:SlicePositions];
    assign read_row[s*SlicePositions+:SlicePositions] = port.rdata;

    sar_ram_sp #(
        .WIDTH(SliceWidth),
        .DEPTH(WindowRounds)
    ) u_store (
        .clk (clk),
        .port(port.mem)
    );
  end

  // The left slot's row also serves the right slot and edge 7 of the measurement slot, because
  // the store is busy with the next row and the write in their cycles.
  row_t held_row_q;

  always_ff @(posedge clk) begin
    if (message_slot.valid && !message_slot.zero && message_slot.cls == ClassLeft) begin
      held_row_q <= read_row;
    end
  end

  // check-to-variable messages
  msg_t left_msg[Lanes][SideEdges];
  msg_t right_msg[Lanes][SideEdges];
  msg_t own_msg[Lanes];
  msg_t above_msg[Lanes];
  msg_t msg_d[Lanes][SideEdges];
  msg_t msg_q[Lanes][SideEdges];

  for (genvar p = 0; p < Lanes; p++) begin : g_message
    for (genvar k = 0; k < SideEdges; k++) begin : g_side
      localparam int unsigned LeftCheck = check_of_qubit(CheckType, k, p);
      localparam int unsigned RightCheck = check_of_qubit(CheckType, SideEdges + k, p);

      assign left_msg[p][k]  = message(read_row[LeftCheck], EdgeWidth'(k));
      assign right_msg[p][k] = message(held_row_q[RightCheck], EdgeWidth'(SideEdges + k));
    end

    assign own_msg[p]   = message(held_row_q[p], EdgeWidth'(EdgeMeasOwn));
    assign above_msg[p] = message(read_row[p], EdgeWidth'(EdgeMeasBelow));
  end

  always_comb begin
    for (int p = 0; p < Lanes; p++) begin
      for (int k = 0; k < SideEdges; k++) begin
        msg_d[p][k] = '0;
      end
    end

    if (message_slot.valid && !message_slot.zero) begin
      case (message_slot.cls)
        ClassLeft:  msg_d = left_msg;
        ClassRight: msg_d = right_msg;
        default: begin
          for (int p = 0; p < Lanes; p++) begin
            if (!(message_slot.final_window && message_slot.top)) begin
              msg_d[p][0] = own_msg[p];
            end
            if (!message_slot.top) begin
              msg_d[p][1] = above_msg[p];
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    msg_q <= msg_d;
  end

  assign c2v.slot = delay_q[LatC2v-1];
  assign c2v.msg  = msg_q;

  // Detection bits of the row that opens two cycles after the request. Ingest picks the ring
  // entry in the request cycle and reads it in the next, so that the pick and the row read sit in
  // cycles of their own.
  logic det_req_q;
  logic [RoundWidth-1:0] det_round_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_req_q   <= 1'b0;
      det_round_q <= '0;
    end else begin
      det_req_q <= ahead_slot.valid &&
          ((ahead_slot.cls == ClassLeft && ahead_slot.round == '0) ||
           (ahead_slot.cls == ClassMeas && !ahead_slot.top));
      det_round_q <= (ahead_slot.cls == ClassMeas) ? ahead_slot.round + 1'b1 : '0;
    end
  end

  assign det.req   = det_req_q;
  assign det.round = det_round_q;

  // incoming variable-to-check messages
  logic [MagWidth-1:0] in_magnitude[Lanes][SideEdges];
  logic in_sign[Lanes][SideEdges];

  for (genvar p = 0; p < Lanes; p++) begin : g_incoming
    for (genvar k = 0; k < SideEdges; k++) begin : g_side
      logic [MagWidth-1:0] low;

      assign low = v2c.msg[p][k][MagWidth-1:0];
      assign in_sign[p][k] = v2c.msg[p][k][MsgWidth-1];
      assign in_magnitude[p][k] = in_sign[p][k] ? -low : low;
    end
  end

  // Accumulator rows of even and odd rounds. The update controls of each bank are kept once for
  // each group of nodes, so that each copy drives the ports of one group. The copies are equal and
  // must stay apart in synthesis.
  (* dont_touch = "true" *) logic [Groups-1:0] bank_left_q[Banks];
  (* dont_touch = "true" *) logic [Groups-1:0] bank_right_q[Banks];
  (* dont_touch = "true" *) logic [Groups-1:0] bank_own_q[Banks];
  (* dont_touch = "true" *) logic [Groups-1:0] bank_below_q[Banks];
  (* dont_touch = "true" *) logic [Groups-1:0] bank_meas_q[Banks];
  (* dont_touch = "true" *) logic [Groups-1:0] bank_open_q[Banks];
  logic [Groups-1:0] bank_update[Banks];
  logic [Positions-1:0] detection_bits;
  state_t bank_state[Banks][Positions];
  logic [Positions-1:0] bank_parity[Banks];

  assign detection_bits = det.bits;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic own_round;
    logic left;
    logic right;
    logic own;
    logic below;
    logic [SideEdges-1:0] present[Groups];
    logic [SideEdges-1:0][EdgeWidth-1:0] edge_index[Groups];

    // The update of each bank is decoded from the slot one cycle before its messages arrive. A
    // measurement slot that updates no row leaves the own and below flags clear, and the ports
    // pick their edge by the own flag alone.
    assign own_round = request_slot.round[0] == 1'(b);
    assign left = request_slot.valid && request_slot.cls == ClassLeft && own_round;
    assign right = request_slot.valid && request_slot.cls == ClassRight && own_round;
    assign own = request_slot.valid && request_slot.cls == ClassMeas && own_round &&
        !(request_slot.final_window && request_slot.top);
    assign below = request_slot.valid && request_slot.cls == ClassMeas && !own_round &&
        !request_slot.top;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_left_q[b]  <= '0;
        bank_right_q[b] <= '0;
        bank_own_q[b]   <= '0;
        bank_below_q[b] <= '0;
        bank_meas_q[b]  <= '0;
        bank_open_q[b]  <= '0;
      end else begin
        bank_left_q[b]  <= {Groups{left}};
        bank_right_q[b] <= {Groups{right}};
        bank_own_q[b]   <= {Groups{own}};
        bank_below_q[b] <= {Groups{below}};
        bank_meas_q[b]  <= {Groups{own || below}};
        bank_open_q[b]  <= {Groups{(left && request_slot.round == '0) || below}};
      end
    end

    for (genvar g = 0; g < Groups; g++) begin : g_group
      assign bank_update[b][g] = bank_left_q[b][g] || bank_right_q[b][g] || bank_meas_q[b][g];

      always_comb begin
        present[g] = (bank_left_q[b][g] || bank_right_q[b][g]) ? '1 : SideEdges'(1);
        for (int k = 0; k < SideEdges; k++) begin
          if (bank_left_q[b][g]) begin
            edge_index[g][k] = EdgeWidth'(k);
          end else if (bank_right_q[b][g]) begin
            edge_index[g][k] = EdgeWidth'(SideEdges + k);
          end else if (bank_own_q[b][g]) begin
            edge_index[g][k] = EdgeWidth'(EdgeMeasOwn);
          end else begin
            edge_index[g][k] = EdgeWidth'(EdgeMeasBelow);
          end
        end
      end
    end

    for (genvar c = 0; c < Positions; c++) begin : g_node
      localparam int unsigned Group = c / GroupNodes;

      port_magnitude_t magnitude;
      logic [SideEdges-1:0] sign;
      logic [SideEdges-1:0] decision;

      for (genvar k = 0; k < SideEdges; k++) begin : g_port
        localparam int unsigned LeftLane = qubit_of_check(CheckType, k, c);
        localparam int unsigned RightLane = qubit_of_check(CheckType, SideEdges + k, c);

        logic [MagWidth-1:0] port_magnitude;
        logic port_sign;
        logic port_decision;

        logic left_port;
        logic right_port;
        logic own_port;
        logic below_port;
        logic meas_port;

        assign left_port  = bank_left_q[b][Group];
        assign right_port = bank_right_q[b][Group];
        assign own_port   = bank_own_q[b][Group];
        assign below_port = bank_below_q[b][Group];
        assign meas_port  = bank_meas_q[b][Group];

        // The flags are one-hot, so each port ors its sources. A measurement slot brings one
        // message, on port 0, and the others carry 31.
        always_comb begin
          port_magnitude = ({MagWidth{left_port}} & in_magnitude[LeftLane][k]) |
              ({MagWidth{right_port}} & in_magnitude[RightLane][k]);
          port_sign = (left_port && in_sign[LeftLane][k]) || (right_port && in_sign[RightLane][k]);
          port_decision = (left_port && v2c.decision[LeftLane]) ||
              (right_port && v2c.decision[RightLane]);
          if (k == 0) begin
            port_magnitude |= ({MagWidth{own_port}} & in_magnitude[c][0]) |
                ({MagWidth{below_port}} & in_magnitude[c][1]);
            port_sign = port_sign || (own_port && in_sign[c][0]) || (below_port && in_sign[c][1]);
            port_decision = port_decision || (meas_port && v2c.decision[c]);
          end else begin
            port_magnitude |= {MagWidth{meas_port}} & MagWidth'(MsgMax);
          end
        end

        assign magnitude[k] = port_magnitude;
        assign sign[k] = port_sign;
        assign decision[k] = port_decision;
      end

      sar_bpd_check_node u_node (
          .clk         (clk),
          .update      (bank_update[b][Group]),
          .open        (bank_open_q[b][Group]),
          .detection   (detection_bits[c]),
          .present     (present[Group]),
          .edge_index  (edge_index[Group]),
          .magnitude   (magnitude),
          .sign        (sign),
          .decision    (decision),
          .min1        (bank_state[b][c].min1),
          .min2        (bank_state[b][c].min2),
          .min_edge    (bank_state[b][c].min_edge),
          .sign_product(bank_state[b][c].sign_product),
          .signs       (bank_state[b][c].signs),
          .parity      (bank_parity[b][c])
      );
    end
  end

  // Magnitudes are stored normalized with the active alpha, which holds for the whole window,
  // so a read only selects and signs them.
  logic finish_bank;

  assign finish_bank = finish_slot.round[0];

  always_comb begin
    for (int c = 0; c < Positions; c++) begin
      write_row[c] = bank_state[finish_bank][c];
      write_row[c].min1 = normalize(bank_state[finish_bank][c].min1, cfg.alpha);
      write_row[c].min2 = normalize(bank_state[finish_bank][c].min2, cfg.alpha);
    end
  end

  // pass result
  logic row_unsatisfied;
  logic pass_unsatisfied;
  logic unsatisfied_q;
  logic done_q;
  logic converged_q;
  logic parity_q;

  assign row_unsatisfied  = |bank_parity[finish_bank];
  assign pass_unsatisfied = row_unsatisfied || (finish_slot.round != '0 && unsatisfied_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsatisfied_q <= 1'b0;
      done_q <= 1'b0;
      converged_q <= 1'b0;
      parity_q <= 1'b0;
    end else begin
      if (write_req) begin
        unsatisfied_q <= pass_unsatisfied;
      end
      done_q <= write_req && finish_slot.pass_last;
      converged_q <= write_req && finish_slot.pass_last && !pass_unsatisfied;
      if (write_req && finish_slot.pass_last) begin
        parity_q <= finish_slot.parity;
      end
    end
  end

  assign pass.done = done_q;
  assign pass.converged = converged_q;
  assign pass.parity = parity_q;

  logic unused;
  assign unused = ^{
    ahead_slot.zero,
    ahead_slot.parity,
    ahead_slot.leg,
    ahead_slot.pass_first,
    ahead_slot.pass_last,
    ahead_slot.final_window,
    ahead_slot.commit,
    ahead_slot.carry,
    message_slot.round,
    message_slot.parity,
    message_slot.leg,
    message_slot.pass_first,
    message_slot.pass_last,
    message_slot.commit,
    message_slot.carry,
    request_slot.zero,
    request_slot.parity,
    request_slot.leg,
    request_slot.pass_first,
    request_slot.pass_last,
    request_slot.commit,
    request_slot.carry,
    arrive_slot.zero,
    arrive_slot.parity,
    arrive_slot.leg,
    arrive_slot.pass_first,
    arrive_slot.pass_last,
    arrive_slot.commit,
    arrive_slot.carry,
    arrive_slot.top,
    arrive_slot.final_window,
    finish_slot.zero,
    finish_slot.leg,
    finish_slot.pass_first,
    finish_slot.top,
    finish_slot.final_window,
    finish_slot.commit,
    finish_slot.carry,
    v2c.slot
  };

endmodule
