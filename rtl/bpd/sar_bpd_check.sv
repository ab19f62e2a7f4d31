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

  sar_ram_if #(
      .WIDTH(RowWidth),
      .DEPTH(WindowRounds)
  ) store ();

  // slot pipeline
  slot_t delay_q[Stages];
  slot_t message_slot;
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
  assign request_slot = delay_q[LatV2c-2];
  assign arrive_slot  = delay_q[LatV2c-1];
  assign finish_slot  = delay_q[LatRowDone-1];

  // check store
  logic read_req;
  logic write_req;
  logic [RoundWidth-1:0] read_round;
  row_t write_row;
  row_t read_row;

  assign read_req = slot.slot.valid && !slot.slot.zero &&
      (slot.slot.cls == ClassLeft || (slot.slot.cls == ClassRight && !slot.slot.top));
  assign read_round = slot.slot.round + RoundWidth'(slot.slot.cls == ClassRight);
  assign write_req = finish_slot.valid && finish_slot.cls == ClassMeas;

  assign store.req = read_req || write_req;
  assign store.we = write_req;
  assign store.addr = write_req ? finish_slot.round : read_round;
  assign store.wdata = write_row;
  assign read_row = store.rdata;

  sar_ram_sp #(
      .WIDTH(RowWidth),
      .DEPTH(WindowRounds)
  ) u_store (
      .clk (clk),
      .port(store.mem)
  );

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
  assign c2v.msg = msg_q;

  // detection bits of the row that the next cycle opens
  assign det.req = request_slot.valid &&
      ((request_slot.cls == ClassLeft && request_slot.round == '0) ||
       (request_slot.cls == ClassMeas && !request_slot.top));
  assign det.round = (request_slot.cls == ClassMeas) ? request_slot.round + 1'b1 : '0;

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

  // accumulator rows of even and odd rounds
  logic [Banks-1:0] bank_left;
  logic [Banks-1:0] bank_right;
  logic [Banks-1:0] bank_own;
  logic [Banks-1:0] bank_below;
  logic [Banks-1:0] bank_open;
  logic [Banks-1:0] bank_update;
  logic [Positions-1:0] detection_bits;
  state_t bank_state[Banks][Positions];
  logic [Positions-1:0] bank_parity[Banks];

  assign detection_bits = det.bits;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic own_round;
    logic [SideEdges-1:0] present;
    logic [SideEdges-1:0][EdgeWidth-1:0] edge_index;

    assign own_round = arrive_slot.round[0] == 1'(b);
    assign bank_left[b] = arrive_slot.valid && arrive_slot.cls == ClassLeft && own_round;
    assign bank_right[b] = arrive_slot.valid && arrive_slot.cls == ClassRight && own_round;
    assign bank_own[b] = arrive_slot.valid && arrive_slot.cls == ClassMeas && own_round &&
        !(arrive_slot.final_window && arrive_slot.top);
    assign bank_below[b] = arrive_slot.valid && arrive_slot.cls == ClassMeas && !own_round &&
        !arrive_slot.top;
    assign bank_open[b] = (bank_left[b] && arrive_slot.round == '0) || bank_below[b];
    assign bank_update[b] = bank_left[b] || bank_right[b] || bank_own[b] || bank_below[b];

    always_comb begin
      present = (bank_left[b] || bank_right[b]) ? '1 : SideEdges'(1);
      for (int k = 0; k < SideEdges; k++) begin
        if (bank_left[b]) begin
          edge_index[k] = EdgeWidth'(k);
        end else if (bank_right[b]) begin
          edge_index[k] = EdgeWidth'(SideEdges + k);
        end else if (own_round) begin
          edge_index[k] = EdgeWidth'(EdgeMeasOwn);
        end else begin
          edge_index[k] = EdgeWidth'(EdgeMeasBelow);
        end
      end
    end

    for (genvar c = 0; c < Positions; c++) begin : g_node
      port_magnitude_t magnitude;
      logic [SideEdges-1:0] sign;
      logic [SideEdges-1:0] decision;

      for (genvar k = 0; k < SideEdges; k++) begin : g_port
        localparam int unsigned LeftLane = qubit_of_check(CheckType, k, c);
        localparam int unsigned RightLane = qubit_of_check(CheckType, SideEdges + k, c);

        logic [MagWidth-1:0] port_magnitude;
        logic port_sign;
        logic port_decision;

        always_comb begin
          if (bank_left[b]) begin
            port_magnitude = in_magnitude[LeftLane][k];
            port_sign = in_sign[LeftLane][k];
            port_decision = v2c.decision[LeftLane];
          end else if (bank_right[b]) begin
            port_magnitude = in_magnitude[RightLane][k];
            port_sign = in_sign[RightLane][k];
            port_decision = v2c.decision[RightLane];
          end else if (k == 0) begin
            port_magnitude = own_round ? in_magnitude[c][0] : in_magnitude[c][1];
            port_sign = own_round ? in_sign[c][0] : in_sign[c][1];
            port_decision = v2c.decision[c];
          end else begin
            port_magnitude = MagWidth'(MsgMax);
            port_sign = 1'b0;
            port_decision = 1'b0;
          end
        end

        assign magnitude[k] = port_magnitude;
        assign sign[k] = port_sign;
        assign decision[k] = port_decision;
      end

      sar_bpd_check_node u_node (
          .clk         (clk),
          .update      (bank_update[b]),
          .open        (bank_open[b]),
          .detection   (detection_bits[c]),
          .present     (present),
          .edge_index  (edge_index),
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
    request_slot.final_window,
    request_slot.commit,
    request_slot.carry,
    arrive_slot.zero,
    arrive_slot.parity,
    arrive_slot.leg,
    arrive_slot.pass_first,
    arrive_slot.pass_last,
    arrive_slot.commit,
    arrive_slot.carry,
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
