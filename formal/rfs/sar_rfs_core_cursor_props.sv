module sar_rfs_core_cursor_props
  import sar_rfs_pkg::*;
  import sar_rfs_core_pkg::*;
#(
    localparam int unsigned ExactWidth = DistanceHighWidth + TimeWidth,
    localparam int unsigned UpperWidth = DistanceHighWidth - (WaitDelayWidth - TimeWidth),
    localparam int unsigned LowerWidth = WaitDelayWidth - TimeWidth
) (
    input logic clk,
    input logic rst_n,

    input core_state_e                  state,
    input logic                         start,
    input logic                         issue,
    input logic                         adjusted,
    input logic                         head_valid,
    input logic        [InstrWidth-1:0] word,
    input logic                         early,
    input logic                         beyond,

    input timer_t                  timer,
    input time_t                   cursor,
    input time_t                   distance_low,
    input logic   [           1:0] distance_carry,
    input logic   [UpperWidth-1:0] upper,
    input logic   [LowerWidth-1:0] lower
);

  typedef logic signed [ExactWidth-1:0] exact_t;

  // cursor and timer in 49 bits, so that they do not wrap with the 48-bit timer
  exact_t cursor_q;
  exact_t timer_q;
  exact_t delay;

  assign delay = (word[OpcodeLsb+:4] == OpWait) ? exact_t'(word[WaitDelayWidth-1:0]) :
      exact_t'(word[DelayWidth-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      cursor_q <= '0;
      timer_q  <= '0;
    end else if (state != StateStopped) begin
      timer_q <= timer_q + 1'b1;
      if (adjusted) begin
        cursor_q <= timer_q + exact_t'(Lead);
      end else if (issue) begin
        cursor_q <= cursor_q + delay;
      end
    end
  end

  exact_t distance;
  exact_t split;
  exact_t ahead;
  logic   wrap_edge;

  assign distance = cursor_q - timer_q;
  assign split = {upper, lower, distance_low} + (exact_t'($signed(distance_carry)) <<< TimeWidth);
  assign ahead = distance + exact_t'(word[DelayWidth-1:0]);
  assign wrap_edge = distance[ExactWidth-1:TimeWidth] == {1'b0, {(DistanceHighWidth - 1) {1'b1}}} ||
      distance[ExactWidth-1:TimeWidth] == {1'b1, {(DistanceHighWidth - 1) {1'b0}}};

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_distance_exact :
  assert property (split == distance)
  else $error("split distance %h, cursor minus timer %h", split, distance);

  a_cursor_low :
  assert property (cursor == cursor_q[TimeWidth-1:0] && timer == timer_q[TimerWidth-1:0])
  else $error("cursor %h and timer %h against %h and %h", cursor, timer, cursor_q, timer_q);

  a_compare_exact :
  assert property (head_valid && !wrap_edge |->
      early == (ahead < exact_t'(Lead)) && beyond == (ahead > exact_t'(Horizon)))
  else $error("early %b and beyond %b with the head %0d cycles ahead", early, beyond, ahead);

endmodule
