module sar_bpd_check_chk
  import sar_bpd_pkg::*;
#(
    parameter int unsigned RowWidth = 1584,
    parameter int unsigned Slices   = 3,
    parameter int unsigned Groups   = 8
) (
    input logic clk,
    input logic rst_n,

    input slot_t slot,
    input slot_t c2v_slot,
    input msg_t  c2v_msg [Lanes][SideEdges],
    input slot_t v2c_slot,
    input msg_t  v2c_msg [Lanes][SideEdges],

    input logic pass_done,
    input logic pass_converged,
    input logic pass_parity,

    input logic                  det_req,
    input logic [RoundWidth-1:0] det_round,

    input logic                  write_req,
    input logic [    Slices-1:0] store_req,
    input logic [    Slices-1:0] store_we,
    input logic [RoundWidth-1:0] store_addr [Slices],
    input logic [  RowWidth-1:0] store_wdata,

    input logic [1:0] bank_left,
    input logic [1:0] bank_right,
    input logic [1:0] bank_own,
    input logic [1:0] bank_below,
    input logic [1:0] bank_open,

    input logic [Groups-1:0] control_copies[12]
);

  localparam int unsigned Banks = 2;
  localparam int unsigned WarmCycles = LatPassResult + 1;
  localparam int unsigned WindowGap = DrainCycles + 1;
  localparam int unsigned MinPassPeriod = 3 * MinPassRounds;
  localparam int unsigned CountWidth = 8;

  typedef struct packed {
    logic [MagWidth-1:0]      min1;
    logic [MagWidth-1:0]      min2;
    logic [EdgeWidth-1:0]     min_edge;
    logic                     sign_product;
    logic [DetectorEdges-1:0] signs;
  } state_t;

  typedef state_t [Positions-1:0] row_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  if ($bits(row_t) != RowWidth) begin : g_layout
    $error("store row of %0d bits against the state layout of %0d", RowWidth, $bits(row_t));
  end

  // cycles since reset, since the last valid slot and since the last pass start
  logic [CountWidth-1:0] warm_q;
  logic [CountWidth-1:0] idle_q;
  logic [CountWidth-1:0] pass_gap_q;
  logic warm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm_q <= '0;
      idle_q <= '1;
      pass_gap_q <= '1;
    end else begin
      if (warm_q != '1) begin
        warm_q <= warm_q + 1'b1;
      end
      if (slot.valid) begin
        idle_q <= '0;
      end else if (idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
      if (slot.valid && slot.pass_first) begin
        pass_gap_q <= CountWidth'(1);
      end else if (pass_gap_q != '1) begin
        pass_gap_q <= pass_gap_q + 1'b1;
      end
    end
  end

  assign warm = int'(warm_q) >= WarmCycles;

  // slot order the store plan relies on
  a_pass_first :
  assert property (slot.valid && slot.pass_first |-> slot.cls == ClassLeft && slot.round == '0)
  else $error("pass starts with slot (%0d, %0d)", slot.round, slot.cls);

  a_pass_last :
  assert property (slot.valid && slot.pass_last |-> slot.cls == ClassMeas && slot.top)
  else $error("pass ends with slot (%0d, %0d)", slot.round, slot.cls);

  a_class_order :
  assert property (slot.valid && slot.cls != ClassLeft |-> $past(
      slot.valid
  ) && $past(
      slot.cls
  ) + 2'd1 == slot.cls && $past(
      slot.round
  ) == slot.round)
  else $error("slot (%0d, %0d) does not follow its round's previous class", slot.round, slot.cls);

  a_round_order :
  assert property (slot.valid && slot.cls == ClassLeft && !slot.pass_first |-> $past(
      slot.valid
  ) && $past(
      slot.cls
  ) == ClassMeas && $past(
      slot.round
  ) + 1'b1 == slot.round && !$past(
      slot.top
  ))
  else $error("left slot of round %0d does not follow the round below", slot.round);

  a_pass_flags :
  assert property (slot.valid && !slot.pass_first |-> slot.zero == $past(
      slot.zero
  ) && slot.final_window == $past(
      slot.final_window
  ) && slot.parity == $past(
      slot.parity
  ))
  else $error("iteration flags change inside a pass");

  a_window_gap :
  assert property (slot.valid && slot.zero && slot.pass_first |-> int'(idle_q) >= WindowGap - 1)
  else $error("window starts %0d cycles after the last slot", idle_q + 1'b1);

  a_pass_period :
  assert property (slot.valid && slot.pass_first && !slot.zero |-> int'(pass_gap_q) >=
      MinPassPeriod)
  else $error("pass starts %0d cycles after the previous one", pass_gap_q);

  // interface timing
  a_c2v_slot :
  assert property (warm |-> c2v_slot == $past(slot, LatC2v))
  else $error("c2v slot is not the slot of %0d cycles before", LatC2v);

  a_v2c_slot :
  assert property (warm |-> v2c_slot.valid == $past(
      slot.valid, LatV2c
  ) && (!v2c_slot.valid || v2c_slot == $past(
      slot, LatV2c
  )))
  else $error("v2c slot is not the slot of %0d cycles before", LatV2c);

  a_pass_on_time :
  assert property (slot.valid && slot.pass_last |-> ##LatPassResult pass_done)
  else $error("no pass result %0d cycles after the last slot of a pass", LatPassResult);

  a_pass_cause :
  assert property (warm && pass_done |-> $past(slot.valid && slot.pass_last, LatPassResult))
  else $error("pass result without a last slot %0d cycles before", LatPassResult);

  a_pass_parity :
  assert property (warm && pass_done |-> pass_parity == $past(slot.parity, LatPassResult))
  else $error("pass result of the wrong iteration parity");

  a_converged_done :
  assert property (pass_converged |-> pass_done)
  else $error("converged without a pass result");

  // messages
  logic c2v_zero;
  logic c2v_in_range;
  logic c2v_spare_zero;
  logic c2v_above_zero;
  logic v2c_in_range;

  always_comb begin
    c2v_zero = 1'b1;
    c2v_in_range = 1'b1;
    c2v_spare_zero = 1'b1;
    c2v_above_zero = 1'b1;
    v2c_in_range = 1'b1;
    for (int p = 0; p < Lanes; p++) begin
      for (int k = 0; k < SideEdges; k++) begin
        c2v_zero &= c2v_msg[p][k] == '0;
        c2v_in_range &= c2v_msg[p][k] != msg_t'(-MsgMax - 1);
        v2c_in_range &= v2c_msg[p][k] != msg_t'(-MsgMax - 1);
      end
      c2v_spare_zero &= c2v_msg[p][SideEdges-1] == '0;
      c2v_above_zero &= c2v_msg[p][1] == '0;
    end
  end

  a_c2v_zero :
  assert property (c2v_slot.valid && c2v_slot.zero |-> c2v_zero)
  else $error("c2v message in iteration 0");

  a_c2v_range :
  assert property (c2v_slot.valid |-> c2v_in_range)
  else $error("c2v message of -32");

  a_c2v_meas_spare :
  assert property (c2v_slot.valid && c2v_slot.cls == ClassMeas |-> c2v_spare_zero)
  else $error("c2v message on side 2 of a measurement slot");

  a_c2v_meas_top :
  assert property (c2v_slot.valid && c2v_slot.cls == ClassMeas && c2v_slot.top |-> c2v_above_zero)
  else $error("c2v message from above the top round");

  a_v2c_range :
  assert property (v2c_slot.valid |-> v2c_in_range)
  else $error("v2c message of -32");

  // detection bits
  a_det_round :
  assert property (det_req |-> int'(det_round) < WindowRounds)
  else $error("detection bits of round %0d requested", det_round);

  a_det_opens :
  assert property (det_req |-> ##2 bank_open != '0)
  else $error("detection bits requested and no row opened");

  a_open_det :
  assert property (warm && bank_open != '0 |-> $past(det_req, 2))
  else $error("row opened without its detection bits");

  // accumulators
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    a_one_update :
    assert property ($onehot0({bank_left[b], bank_right[b], bank_own[b], bank_below[b]}))
    else $error("bank %0d takes more than one update", b);

    a_open_kind :
    assert property (bank_open[b] |-> bank_left[b] || bank_below[b])
    else $error("bank %0d opened by neither a left slot nor the round below", b);
  end

  for (genvar f = 0; f < 12; f++) begin : g_copies
    a_copies_agree :
    assert property (control_copies[f] == '0 || control_copies[f] == '1)
    else $error("copies of update control %0d differ: %b", f, control_copies[f]);
  end

  // rows held by the accumulators, as seen on the v2c interface
  localparam int unsigned SeenLeft = 0;
  localparam int unsigned SeenRight = 1;
  localparam int unsigned SeenMeas = 2;

  logic [RoundWidth-1:0] held_round_q[Banks];
  logic [2:0] seen_q[Banks];
  logic [Banks-1:0] below_q;
  logic [WindowRounds-1:0] stale_q;
  logic arrive_bank;
  logic arrive_opens;
  logic [RoundWidth-1:0] arrive_round;

  assign arrive_bank = v2c_slot.round[0];
  assign arrive_opens = v2c_slot.valid && (v2c_slot.cls == ClassLeft ?
      v2c_slot.round == '0 : v2c_slot.cls == ClassMeas && !v2c_slot.top);
  assign arrive_round = (v2c_slot.cls == ClassMeas) ? v2c_slot.round + 1'b1 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        held_round_q[b] <= '1;
        seen_q[b] <= '0;
      end
      below_q <= '0;
      stale_q <= '1;
    end else begin
      if (v2c_slot.valid) begin
        case (v2c_slot.cls)
          ClassLeft: begin
            if (v2c_slot.round == '0) begin
              held_round_q[0] <= '0;
              seen_q[0] <= 3'(1 << SeenLeft);
              below_q[0] <= 1'b0;
            end else begin
              seen_q[arrive_bank][SeenLeft] <= 1'b1;
            end
          end
          ClassRight: seen_q[arrive_bank][SeenRight] <= 1'b1;
          default: begin
            seen_q[arrive_bank][SeenMeas] <= 1'b1;
            if (!v2c_slot.top) begin
              held_round_q[!arrive_bank] <= arrive_round;
              seen_q[!arrive_bank] <= '0;
              below_q[!arrive_bank] <= 1'b1;
            end
          end
        endcase
      end

      if (write_req) begin
        stale_q[store_addr[0]] <= 1'b0;
      end
      if (arrive_opens) begin
        stale_q[arrive_round] <= 1'b1;
      end
    end
  end

  a_row_held :
  assert property (v2c_slot.valid && !(v2c_slot.cls == ClassLeft && v2c_slot.round == '0) |->
      held_round_q[arrive_bank] == v2c_slot.round)
  else $error("slot of round %0d reaches a row that was not opened", v2c_slot.round);

  // check store; the reads that a slot needs, against the port of every slice
  row_t write_row;
  logic write_ordered;
  logic read_req;
  logic [RoundWidth-1:0] read_round;
  logic [RoundWidth-1:0] finish_round_q;

  assign write_row = store_wdata;
  assign read_req = slot.valid && !slot.zero &&
      (slot.cls == ClassLeft || (slot.cls == ClassRight && !slot.top));
  assign read_round = slot.round + RoundWidth'(slot.cls == ClassRight);

  always_ff @(posedge clk) begin
    finish_round_q <= v2c_slot.round;
  end

  always_comb begin
    write_ordered = 1'b1;
    for (int c = 0; c < Positions; c++) begin
      write_ordered &= write_row[c].min1 <= write_row[c].min2;
    end
  end

  a_read_write_apart :
  assert property (!(read_req && write_req))
  else $error("check store read and write in one cycle");

  a_read_row :
  assert property (read_req |-> int'(read_round) < WindowRounds)
  else $error("check store read of row %0d", read_round);

  a_read_written :
  assert property (read_req |-> !stale_q[read_round])
  else $error("check store row %0d read before the write of its last pass", read_round);

  a_write_complete :
  assert property (write_req |-> held_round_q[store_addr[0][0]] == store_addr[0] &&
      seen_q[store_addr[0][0]] == '1 && (store_addr[0] == '0 || below_q[store_addr[0][0]]))
  else $error("check store row %0d written before it is complete", store_addr[0]);

  a_write_ordered :
  assert property (write_req |-> write_ordered)
  else $error("check store row %0d written with min1 above min2", store_addr[0]);

  for (genvar s = 0; s < Slices; s++) begin : g_slice
    a_store_read :
    assert property (read_req |-> store_req[s] && !store_we[s] && store_addr[s] == read_round)
    else $error("slice %0d does not read row %0d for its slot", s, read_round);

    a_store_write :
    assert property (store_we[s] == write_req &&
        (!write_req || (store_req[s] && store_addr[s] == finish_round_q)))
    else $error("slice %0d writes apart from the completed row %0d", s, finish_round_q);

    a_store_row :
    assert property (store_req[s] |-> int'(store_addr[s]) < WindowRounds)
    else $error("slice %0d accesses row %0d", s, store_addr[s]);

    a_slices_agree :
    assert property (store_req[s] == store_req[0] && store_we[s] == store_we[0] &&
        (!store_req[s] || store_addr[s] == store_addr[0]))
    else $error("slice %0d port differs from slice 0", s);
  end

endmodule
