module sar_rfs_round_props
  import sar_rfs_pkg::*;
#(
    localparam int unsigned CountWidth = $clog2(PendingDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic   result_valid,
    input qubit_t result_qubit,
    input logic   result_bit,

    input logic   push,
    input types_t types,
    input time_t  deadline,
    input logic   start,
    input logic   flush,
    input time_t  timer,
    input types_t room,
    input logic   idle,

    input types_t                  close,
    input types_t                  head_from_data,
    input round_bits_t [Types-1:0] round,
    input round_bits_t [Types-1:0] mask,
    input data_bits_t              data_mask,
    input data_bits_t              data_bits
);

  // deadlines of the pending ROUNDs, and the results since the last clear of each mask
  time_t deadline_q[Types][PendingDepth+1];
  logic [CountWidth-1:0] queued_q[Types];
  round_bits_t got_mask_q[Types];
  round_bits_t got_bits_q[Types];
  data_bits_t got_data_mask_q;
  data_bits_t got_data_bits_q;
  round_bits_t check_hit[Types];
  data_bits_t data_hit;

  always_comb begin
    for (int unsigned t = 0; t < Types; t++) begin
      for (int unsigned c = 0; c < Checks; c++) begin
        check_hit[t][c] = result_valid &&
            32'(result_qubit) == ((t == TypeX) ? XCheckBase : ZCheckBase) + c;
      end
    end
    for (int unsigned d = 0; d < DataQubits; d++) begin
      data_hit[d] = result_valid && 32'(result_qubit) == d;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < Types; t++) begin
      logic [CountWidth-1:0] kept;

      kept = queued_q[t] - CountWidth'(close[t] && queued_q[t] != '0);
      if (close[t]) begin
        for (int unsigned i = 0; i < PendingDepth; i++) begin
          deadline_q[t][i] <= deadline_q[t][i+1];
        end
      end
      if (push && types[t] && 32'(kept) <= PendingDepth) begin
        deadline_q[t][kept] <= deadline;
      end
      if (!rst_n || flush) begin
        queued_q[t] <= '0;
      end else begin
        queued_q[t] <= kept + CountWidth'(push && types[t]);
      end

      if (!rst_n || start || (close[t] && !head_from_data[t])) begin
        got_mask_q[t] <= check_hit[t];
      end else begin
        got_mask_q[t] <= got_mask_q[t] | check_hit[t];
      end
      got_bits_q[t] <= (got_bits_q[t] & ~check_hit[t]) | (check_hit[t] & {Checks{result_bit}});
    end

    if (!rst_n || start || (close & head_from_data) != '0) begin
      got_data_mask_q <= data_hit;
    end else begin
      got_data_mask_q <= got_data_mask_q | data_hit;
    end
    got_data_bits_q <= (got_data_bits_q & ~data_hit) | (data_hit & {DataQubits{result_bit}});
  end

  types_t late;
  types_t stray;
  types_t check_wrong;
  logic data_wrong;
  time_t past;

  always_comb begin
    late = '0;
    for (int unsigned t = 0; t < Types; t++) begin
      for (int unsigned i = 0; i < PendingDepth; i++) begin
        past = timer - deadline_q[t][i];
        if (i < 32'(queued_q[t]) && !past[TimeWidth-1] && 32'(past) > PendingDepth - 1) begin
          late[t] = 1'b1;
        end
      end
      stray[t] = close[t] && queued_q[t] == '0;
      check_wrong[t] = close[t] && !head_from_data[t] && (mask[t] != got_mask_q[t] ||
          (round[t] & got_mask_q[t]) != (got_bits_q[t] & got_mask_q[t]));
    end
    data_wrong = (close & head_from_data) != '0 && (data_mask != got_data_mask_q ||
        (data_bits & got_data_mask_q) != (got_data_bits_q & got_data_mask_q));
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_closes_by_deadline :
  assert property (late == '0)
  else $error("ROUND of types %b pending more than %0d cycles past its deadline", late,
              PendingDepth - 1);

  a_no_stray_close :
  assert property (stray == '0)
  else $error("types %b closed with no ROUND pending", stray);

  a_idle_exact :
  assert property (idle == (queued_q[TypeX] == '0 && queued_q[TypeZ] == '0))
  else $error("idle %b against the pending ROUNDs", idle);

  a_result_lands :
  assert property (check_wrong == '0)
  else $error("closed round of types %b departs from the results received", check_wrong);

  a_data_lands :
  assert property (!data_wrong)
  else $error("round from data departs from the data results received");

  for (genvar t = 0; t < Types; t++) begin : g_type
    a_room_exact :
    assert property (room[t] == (32'(queued_q[t]) < PendingDepth))
    else $error("type %0d room %b with %0d pending", t, room[t], queued_q[t]);
  end

endmodule
