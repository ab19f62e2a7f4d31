module sar_bpd_var_chk
  import sar_bpd_pkg::*;
#(
    parameter  int unsigned Slices   = 2,
    localparam int unsigned RowWidth = Lanes * MarginalWidth
) (
    input logic clk,
    input logic rst_n,

    input slot_t slot,

    input slot_t c2v_slot,
    input msg_t  c2v_msg [Lanes][SideEdges],

    input slot_t             v2c_slot,
    input msg_t              v2c_msg     [Lanes][SideEdges],
    input logic  [Lanes-1:0] v2c_decision,

    input logic [DataQubits-1:0] flip [2],
    input logic [     Lanes-1:0] carry[2],

    input logic [    Slices-1:0] store_req [Classes],
    input logic [    Slices-1:0] store_we  [Classes],
    input logic [RoundWidth-1:0] store_addr[Classes][Slices],
    input logic [  RowWidth-1:0] write_row
);

  localparam int unsigned History = LatV2c + 1;
  localparam int unsigned LatWrite = LatV2c - 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Past values are kept in registers of their own, because Verilator mixes up $past and $stable
  // inside a generate block with those of another iteration.
  slot_t issued_q[1:LatV2c];
  logic [Lanes-1:0] sign_q;
  logic write_check_q;
  logic [DataQubits-1:0] flip_q[2];
  logic [Lanes-1:0] carry_q[2];
  logic out_first_q;
  logic out_commit_q;
  logic out_carry_q;
  logic [1:0] out_cls_q;
  logic [Lanes-1:0] decision_q;

  slot_t history[History];
  logic [1:0] in_flight;
  logic present;

  always_ff @(posedge clk) begin
    issued_q[1] <= rst_n ? slot : '0;
    for (int unsigned stage = 2; stage <= LatV2c; stage++) begin
      issued_q[stage] <= rst_n ? issued_q[stage-1] : '0;
    end
  end

  always_ff @(posedge clk) begin
    write_check_q <= rst_n && issued_q[LatWrite].valid;
    for (int unsigned p = 0; p < Lanes; p++) begin
      sign_q[p] <= write_row[p*MarginalWidth+MarginalWidth-1];
    end
    flip_q <= flip;
    carry_q <= carry;
    out_first_q <= v2c_slot.pass_first;
    out_commit_q <= v2c_slot.commit;
    out_carry_q <= v2c_slot.carry;
    out_cls_q <= v2c_slot.cls;
    decision_q <= v2c_decision;
  end

  always_comb begin
    history[0] = slot;
    for (int unsigned stage = 1; stage < History; stage++) begin
      history[stage] = issued_q[stage];
    end
    in_flight = '0;
    for (int unsigned stage = 0; stage < History; stage++) begin
      if (history[stage].valid) begin
        in_flight[history[stage].parity] = 1'b1;
      end
    end
  end

  assign present = !(v2c_slot.cls == ClassMeas && v2c_slot.top && v2c_slot.final_window);

  // issued slots
  a_slot_known :
  assert property (slot.valid |-> slot.cls != 2'd3 && int'(slot.round) < WindowRounds)
  else $error("slot of class %0d in round %0d", slot.cls, slot.round);

  // stage timing
  a_v2c_timing :
  assert property (v2c_slot == issued_q[LatV2c])
  else $error("v2c slot is not the slot issued %0d cycles before", LatV2c);

  a_c2v_timing :
  assert property (c2v_slot.valid == issued_q[LatC2v].valid &&
      (!c2v_slot.valid || c2v_slot == issued_q[LatC2v]))
  else $error("c2v slot is not the slot issued %0d cycles before", LatC2v);

  // variable store banks; a slot after iteration 0 reads the marginals of its class and round,
  // and every slot writes them back, on the port of each slice
  for (genvar bank = 0; bank < Classes; bank++) begin : g_bank
    logic read_due;
    logic write_due;

    assign read_due  = slot.valid && slot.cls == 2'(bank);
    assign write_due = issued_q[LatWrite].valid && issued_q[LatWrite].cls == 2'(bank);

    a_one_access :
    assert property (!(read_due && write_due))
    else $error("bank %0d read and written in one cycle", bank);

    for (genvar s = 0; s < Slices; s++) begin : g_slice
      a_read_issue :
      assert property (read_due && !slot.zero |->
          store_req[bank][s] && !store_we[bank][s] && store_addr[bank][s] == slot.round)
      else $error("slot of class %0d did not read slice %0d of its bank", bank, s);

      a_read_row :
      assert property (store_req[bank][s] |-> int'(store_addr[bank][s]) < WindowRounds)
      else $error("bank %0d slice %0d accesses row %0d", bank, s, store_addr[bank][s]);

      a_write_timing :
      assert property (store_req[bank][s] && store_we[bank][s] |-> write_due &&
          store_addr[bank][s] == issued_q[LatWrite].round)
      else $error("bank %0d written without a slot issued %0d cycles before", bank, LatWrite);

      a_write_due :
      assert property (write_due |-> store_req[bank][s] && store_we[bank][s])
      else $error("slot of class %0d did not write its marginals back", bank);

      a_slices_agree :
      assert property (store_req[bank][s] == store_req[bank][0] &&
          store_we[bank][s] == store_we[bank][0] &&
          (!store_req[bank][s] || store_addr[bank][s] == store_addr[bank][0]))
      else $error("bank %0d slice %0d port differs from slice 0", bank, s);
    end
  end

  // lanes
  for (genvar p = 0; p < Lanes; p++) begin : g_lane
    marginal_t marginal;

    assign marginal = write_row[p*MarginalWidth+:MarginalWidth];

    a_marginal_range :
    assert property (issued_q[LatWrite].valid |-> marginal >= -marginal_t'(MarginalMax))
    else $error("lane %0d marginal %0d out of range", p, marginal);

    a_decision_sign :
    assert property (write_check_q && v2c_slot.valid && present |-> v2c_decision[p] == sign_q[p])
    else $error("lane %0d decision differs from the sign of its marginal", p);

    a_meas_side :
    assert property (v2c_slot.valid && v2c_slot.cls == ClassMeas |-> v2c_msg[p][2] == '0)
    else $error("lane %0d measurement variable sent on side 2", p);

    a_absent :
    assert property (v2c_slot.valid && !present |->
        !v2c_decision[p] && v2c_msg[p][0] == '0 && v2c_msg[p][1] == '0)
    else $error("lane %0d top measurement of a final window sent or decided", p);

    a_c2v_zero :
    assert property (issued_q[LatC2v].valid && issued_q[LatC2v].zero |->
        c2v_msg[p][0] == '0 && c2v_msg[p][1] == '0 &&
        (issued_q[LatC2v].cls == ClassMeas || c2v_msg[p][2] == '0))
    else $error("lane %0d check message in iteration 0", p);

    a_c2v_top :
    assert property (issued_q[LatC2v].valid && issued_q[LatC2v].cls == ClassMeas &&
                     issued_q[LatC2v].top |-> c2v_msg[p][1] == '0)
    else $error("lane %0d message from above the top round", p);

    for (genvar side = 0; side < SideEdges; side++) begin : g_side
      a_v2c_range :
      assert property (v2c_slot.valid |-> v2c_msg[p][side] >= -msg_t'(MsgMax))
      else $error("lane %0d side %0d message %0d out of range", p, side, v2c_msg[p][side]);

      a_c2v_range :
      assert property (issued_q[LatC2v].valid |-> c2v_msg[p][side] >= -msg_t'(MsgMax))
      else $error("lane %0d side %0d check message %0d out of range", p, side, c2v_msg[p][side]);
    end
  end

  // decision copies
  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    logic idle_check_q;
    logic update_check_q;
    logic first_check_q;

    always_ff @(posedge clk) begin
      idle_check_q <= rst_n && !in_flight[parity];
      update_check_q <= rst_n && v2c_slot.valid && v2c_slot.parity == 1'(parity);
      first_check_q <= rst_n && v2c_slot.valid && v2c_slot.parity == 1'(parity) &&
          v2c_slot.pass_first;
    end

    a_stable :
    assert property (idle_check_q |-> flip[parity] == flip_q[parity] &&
        carry[parity] == carry_q[parity])
    else $error("parity %0d copy changed with no slot of its parity in flight", parity);

    a_first_clears :
    assert property (first_check_q |-> flip[parity][DataQubits-1:Lanes] == '0 &&
        carry[parity] == '0 && flip[parity][Lanes-1:0] == (out_commit_q ? decision_q : '0))
    else $error("first slot did not replace the parity %0d copy", parity);

    a_update :
    assert property (update_check_q && !out_first_q |->
        flip[parity][Lanes-1:0] == (flip_q[parity][Lanes-1:0] ^
            ((out_commit_q && out_cls_q == ClassLeft) ? decision_q : '0)) &&
        flip[parity][DataQubits-1:Lanes] == (flip_q[parity][DataQubits-1:Lanes] ^
            ((out_commit_q && out_cls_q == ClassRight) ? decision_q : '0)) &&
        carry[parity] == ((out_carry_q && out_cls_q == ClassMeas) ? decision_q : carry_q[parity]))
    else $error("parity %0d copy took the decisions wrongly", parity);
  end

endmodule
