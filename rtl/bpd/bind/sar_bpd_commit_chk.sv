module sar_bpd_commit_chk
  import sar_bpd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         end_valid,
    input cause_e                       end_cause,
    input logic                         end_parity,
    input logic   [       LegWidth-1:0] end_leg,
    input logic   [      IterWidth-1:0] end_iteration,
    input logic   [GlobalIterWidth-1:0] end_global,
    input logic   [RoundIndexWidth-1:0] end_first,
    input logic   [     RoundWidth-1:0] end_rounds,
    input logic                         end_closing,
    input logic                         end_final,
    input logic   [     StampWidth-1:0] end_stamp,
    input logic                         record_full,

    input logic [DataQubits-1:0] dec_flip [          2],
    input logic [     Lanes-1:0] dec_carry[          2],
    input logic [DataQubits-1:0] obs_mask [Observables],

    input logic                  free_valid,
    input logic [RoundWidth-1:0] free_count,
    input logic [     Lanes-1:0] free_carry,
    input logic [StampWidth-1:0] free_now,

    input logic                         evt_record,
    input logic                         evt_closing,
    input cause_e                       evt_cause,
    input logic   [GlobalIterWidth-1:0] evt_iteration,
    input logic   [     StampWidth-1:0] evt_latency,
    input logic                         evt_waiting,

    input logic                   tvalid,
    input logic                   tready,
    input logic [RecordWidth-1:0] tdata,
    input logic                   tlast
);

  typedef logic [RecordWidth-1:0] record_t;

  // reference of the ending window
  logic converged;
  logic closing;
  logic final_window;
  logic [DataQubits-1:0] flip;
  logic [RoundWidth-1:0] rounds;
  logic [Lanes-1:0] carry;
  record_t record;

  // the reference one and two cycles after the end
  logic first_valid_q;
  logic [RoundWidth-1:0] first_rounds_q;
  logic [Lanes-1:0] first_carry_q;
  record_t first_record_q;
  logic first_closing_q;
  logic [GlobalIterWidth-1:0] first_global_q;
  logic [StampWidth-1:0] first_stamp_q;
  logic second_valid_q;
  record_t second_record_q;

  // the record in the register and the one taken last
  logic held_closing_q;
  logic [GlobalIterWidth-1:0] held_global_q;
  logic [StampWidth-1:0] held_stamp_q;
  logic handshake;
  logic taken_q;
  logic taken_closing_q;
  cause_e taken_cause_q;
  logic [GlobalIterWidth-1:0] taken_global_q;
  logic [StampWidth-1:0] taken_latency_q;

  assign converged = end_cause == CauseNone;
  assign closing = end_closing;
  assign final_window = end_final && !closing;
  assign flip = converged ? dec_flip[end_parity] : '0;
  assign rounds = (final_window || closing) ? end_rounds : RoundWidth'(CommitRounds);
  assign carry = (converged && !final_window) ? dec_carry[end_parity] : '0;

  always_comb begin
    record = '0;
    record[DataQubits-1:0] = flip;
    for (int unsigned j = 0; j < Observables; j++) begin
      record[RecObsLsb+j] = ^(flip & obs_mask[j]);
    end
    record[RecFirstLsb+:RoundIndexWidth] = end_first;
    record[RecRoundsLsb+:RoundWidth] = rounds;
    record[RecFailedBit] = !converged;
    record[RecFinalBit] = final_window;
    record[RecLastBit] = final_window || closing;
    record[RecCauseLsb+:2] = end_cause;
    if (converged) begin
      record[RecLegLsb+:LegWidth]   = end_leg;
      record[RecIterLsb+:IterWidth] = end_iteration;
    end
  end

  assign handshake = tvalid && tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
      second_valid_q <= 1'b0;
      taken_q <= 1'b0;
    end else begin
      first_valid_q <= end_valid;
      second_valid_q <= first_valid_q;
      taken_q <= handshake;
    end
    first_rounds_q  <= rounds;
    first_carry_q   <= carry;
    first_record_q  <= record;
    first_closing_q <= closing;
    first_global_q  <= end_global;
    first_stamp_q   <= end_stamp;
    second_record_q <= first_record_q;
    if (first_valid_q) begin
      held_closing_q <= first_closing_q;
      held_global_q  <= first_global_q;
      held_stamp_q   <= first_stamp_q;
    end
    if (handshake) begin
      taken_closing_q <= held_closing_q;
      taken_cause_q   <= cause_e'(tdata[RecCauseLsb+:2]);
      taken_global_q  <= held_global_q;
      taken_latency_q <= free_now - held_stamp_q;
    end
  end

  // AXI4-Stream master
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("tvalid dropped before the record was taken");

  a_tdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("record changed while waiting");

  a_tlast_bit :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tlast == tdata[RecLastBit])
  else $error("tlast %b, record last bit %b", tlast, tdata[RecLastBit]);

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid |-> tdata[RecordWidth-1:RecIterLsb+IterWidth] == '0)
  else $error("reserved record bits set");

  a_failed_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && tdata[RecFailedBit] |-> tdata[RecObsLsb+Observables-1:0] == '0 &&
      tdata[RecIterLsb+IterWidth-1:RecLegLsb] == '0)
  else $error("failed record with flips, observables, leg or iteration");

  // record register
  a_end_while_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> !record_full && !first_valid_q && !second_valid_q)
  else $error("window end while a record is pending");

  a_record_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) second_valid_q |-> tvalid && !$past(
      tvalid
  ) && tdata == second_record_q)
  else $error("record two cycles after the end is %h, expected %h", tdata, second_record_q);

  a_record_from_end :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !$past(tvalid) |-> second_valid_q)
  else $error("record valid without a window end two cycles before");

  a_record_full :
  assert property (@(posedge clk) disable iff (!rst_n) record_full == tvalid)
  else $error("record full %b with tvalid %b", record_full, tvalid);

  // freed rounds and carry
  a_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid == first_valid_q)
  else $error("free %b one cycle after an end %b", free_valid, first_valid_q);

  a_free_content :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> free_count == first_rounds_q && free_carry == first_carry_q)
  else $error("freed %0d rounds, expected %0d, or carry wrong", free_count, first_rounds_q);

  // events
  a_record_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) evt_waiting == tvalid)
  else $error("record waiting %b with tvalid %b", evt_waiting, tvalid);

  a_record_event :
  assert property (@(posedge clk) disable iff (!rst_n) evt_record == taken_q)
  else $error("record event %b, record taken a cycle before %b", evt_record, taken_q);

  // a closing record has no latency, and the registers ignore its field
  a_record_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_record |-> evt_closing == taken_closing_q && evt_cause == taken_cause_q &&
      evt_iteration == taken_global_q && (evt_closing || evt_latency == taken_latency_q))
  else $error("record event fields, latency %0d expected %0d", evt_latency, taken_latency_q);

endmodule
