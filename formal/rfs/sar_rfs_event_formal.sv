module sar_rfs_event_formal
  import sar_rfs_pkg::*;
#(
    parameter int unsigned PUSH_PORTS = Ports,
    localparam int unsigned CountWidth = $clog2(PortDepth + 2),
    localparam int unsigned SlotWidth = $clog2(PortDepth)
) (
    input logic clk,

    // free choices of the core
    input logic pick_push,
    input logic [PortWidth-1:0] pick_port,
    input logic [MaskWidth-1:0] pick_mask,
    input logic [CodeWidth-1:0] pick_code,
    input time_t pick_time,
    input logic pick_flush,
    input time_t pick_timer,
    input logic pick_watch_first,
    input logic pick_watch_second
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  sar_rfs_evq_if events ();
  sar_rfs_cnt_if counters ();

  logic [Ports-1:0] ev_valid;
  logic [Ports*MaskWidth-1:0] ev_mask;
  logic [Ports*CodeWidth-1:0] ev_code;

  sar_rfs_event u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .events  (events.queue),
      .counters(counters.event_queue),
      .ev_valid(ev_valid),
      .ev_mask (ev_mask),
      .ev_code (ev_code)
  );

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // core side
  time_t timer_q;
  logic counting;

  assign events.push = pick_push;
  assign events.port = pick_port;
  assign events.mask = pick_mask;
  assign events.code = pick_code;
  assign events.event_time = pick_time;
  assign events.flush = pick_flush;
  assign events.timer = timer_q;

  // events of each port that have not left, and the last time pushed to each port
  typedef logic [CountWidth-1:0] count_t;

  count_t queued_q[Ports];
  time_t last_time_q[Ports];
  logic [Ports-1:0] port_push;
  logic any_queued;

  always_comb begin
    any_queued = 1'b0;
    for (int unsigned p = 0; p < Ports; p++) begin
      port_push[p] = events.push && events.port == PortWidth'(p);
      any_queued = any_queued || queued_q[p] != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < Ports; p++) begin
      if (!rst_n || events.flush) begin
        queued_q[p] <= '0;
      end else begin
        queued_q[p] <= queued_q[p] + count_t'(port_push[p]) - count_t'(ev_valid[p]);
      end
      if (port_push[p]) begin
        last_time_q[p] <= events.event_time;
      end
    end
  end

  // The timer counts while any event waits or is pushed, as it does while the core runs or drains,
  // and is free otherwise, which covers a stopped core and a new start.
  assign counting = any_queued || events.push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q <= pick_timer;
    end else if (counting) begin
      timer_q <= timer_q + 1'b1;
    end else begin
      timer_q <= pick_timer;
    end
  end

  // core contract
  time_t ahead;
  time_t step;

  assign ahead = events.event_time - events.timer;
  assign step  = events.event_time - last_time_q[events.port];

  always_comb begin
    if (rst_n) begin
      assume (!events.push || 32'(events.port) < PUSH_PORTS);
      assume (!events.push || !events.full[events.port]);
      assume (!events.push || (ahead >= time_t'(Lead) && ahead <= time_t'(Horizon)));
      assume (!events.push || queued_q[events.port] == '0 ||
              (step != '0 && step <= time_t'(Horizon)));
      assume (!(events.push && events.flush));
    end else begin
      assume (!events.push && !events.flush);
    end
  end

  // watched events
  logic first_valid_q;
  logic [PortWidth-1:0] first_port_q;
  time_t first_time_q;
  logic [MaskWidth-1:0] first_mask_q;
  logic [CodeWidth-1:0] first_code_q;
  count_t first_ahead_q;
  logic first_take;
  logic first_leaves;

  logic second_valid_q;
  logic [PortWidth-1:0] second_port_q;
  time_t second_time_q;
  logic [MaskWidth-1:0] second_mask_q;
  logic [CodeWidth-1:0] second_code_q;
  count_t second_ahead_q;
  logic second_take;
  logic second_leaves;

  assign first_take = events.push && !first_valid_q && pick_watch_first;
  assign second_take = events.push && first_valid_q && !second_valid_q && pick_watch_second;
  assign first_leaves = first_valid_q && ev_valid[first_port_q] && first_ahead_q == '0;
  assign second_leaves = second_valid_q && ev_valid[second_port_q] && second_ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || events.flush) begin
      first_valid_q <= 1'b0;
    end else if (first_take) begin
      first_valid_q <= 1'b1;
      first_port_q  <= events.port;
      first_time_q  <= events.event_time;
      first_mask_q  <= events.mask;
      first_code_q  <= events.code;
      first_ahead_q <= queued_q[events.port] - count_t'(ev_valid[events.port]);
    end else if (first_leaves) begin
      first_valid_q <= 1'b0;
    end else if (first_valid_q && ev_valid[first_port_q]) begin
      first_ahead_q <= first_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || events.flush) begin
      second_valid_q <= 1'b0;
    end else if (second_take) begin
      second_valid_q <= 1'b1;
      second_port_q  <= events.port;
      second_time_q  <= events.event_time;
      second_mask_q  <= events.mask;
      second_code_q  <= events.code;
      second_ahead_q <= queued_q[events.port] - count_t'(ev_valid[events.port]);
    end else if (second_leaves) begin
      second_valid_q <= 1'b0;
    end else if (second_valid_q && ev_valid[second_port_q]) begin
      second_ahead_q <= second_ahead_q - 1'b1;
    end
  end

  // the watched event on its port
  logic first_shown;
  logic second_shown;
  logic first_due;
  logic second_due;

  always_comb begin
    first_shown = 1'b0;
    second_shown = 1'b0;
    for (int unsigned p = 0; p < PUSH_PORTS; p++) begin
      if (first_port_q == PortWidth'(p)) begin
        first_shown = ev_mask[MaskWidth*p+:MaskWidth] == first_mask_q &&
            ev_code[CodeWidth*p+:CodeWidth] == first_code_q && timer_q == first_time_q;
      end
      if (second_port_q == PortWidth'(p)) begin
        second_shown = ev_mask[MaskWidth*p+:MaskWidth] == second_mask_q &&
            ev_code[CodeWidth*p+:CodeWidth] == second_code_q && timer_q == second_time_q;
      end
    end
  end

  assign first_due = first_valid_q && timer_q == first_time_q;
  assign second_due = second_valid_q && timer_q == second_time_q;

  // flush: nothing leaves in the next cycle
  logic flushed_q;

  always_ff @(posedge clk) begin
    flushed_q <= rst_n && events.flush;
  end

  // port state as the core sees it, where an event on its port is no longer held
  logic [Ports-1:0] held;
  logic [Ports-1:0] stray;
  logic [Ports-1:0] full_wrong;
  logic [Ports-1:0] idle_wrong;
  logic [EventCountWidth-1:0] shown_count;

  always_comb begin
    shown_count = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      held[p] = queued_q[p] != count_t'(ev_valid[p]);
      stray[p] = ev_valid[p] && queued_q[p] == '0;
      full_wrong[p] = events.full[p] != (queued_q[p] - count_t'(ev_valid[p]) ==
          count_t'(PortDepth));
      idle_wrong[p] = !ev_valid[p] && (ev_mask[MaskWidth*p+:MaskWidth] != '0 ||
          ev_code[CodeWidth*p+:CodeWidth] != '0);
      shown_count = shown_count + EventCountWidth'(ev_valid[p]);
    end
  end

  always_comb begin
    if (rst_n) begin
      f_leaves_at_time_first : assert (!first_due || first_leaves);
      f_leaves_at_time_second : assert (!second_due || second_leaves);
      f_leaves_as_pushed_first : assert (!first_leaves || first_shown);
      f_leaves_as_pushed_second : assert (!second_leaves || second_shown);
      f_no_stray : assert (stray == '0);
      f_flush_discards : assert (!flushed_q || ev_valid == '0);
      f_full : assert (full_wrong == '0);
      f_empty : assert (events.empty == (held == '0));
      f_events_counted : assert (counters.events == shown_count);
      f_idle_zero : assert (idle_wrong == '0);
    end
  end

  // Invariants that close the induction: each port holds exactly the events that have not left,
  // in time order within the horizon, and each watched event sits in its place. The newest
  // entry of a port can still be in the push stage.
  for (genvar p = 0; p < PUSH_PORTS; p++) begin : g_port
    logic [SlotWidth-1:0] head;
    logic [CountWidth-1:0] count;
    logic [CountWidth-1:0] total;
    logic staged;
    time_t entry_time[PortDepth];
    time_t lead[PortDepth];
    logic [PortDepth-1:0] order_wrong;

    assign head = u_dut.head_q[p];
    assign count = CountWidth'(u_dut.count_q[p]);
    assign staged = u_dut.write[p];
    assign total = count + CountWidth'(staged);

    always_comb begin
      for (int unsigned o = 0; o < PortDepth; o++) begin
        entry_time[o] = (staged && o == 32'(count)) ? u_dut.stage_time_q :
            u_dut.entry_time_q[p][head+SlotWidth'(o)];
        lead[o] = entry_time[o] - timer_q;
        order_wrong[o] = o < 32'(total) && (lead[o] == '0 || lead[o] > time_t'(Horizon) ||
            (o > 0 && lead[o] <= lead[(o+PortDepth-1)%PortDepth]));
      end
    end

    always_comb begin
      if (rst_n) begin
        f_queued : assert (queued_q[p] == total + count_t'(ev_valid[p]));
        f_pointers : assert (u_dut.tail_q[p] - head == SlotWidth'(count) &&
                             count <= count_t'(PortDepth) && total <= count_t'(PortDepth) &&
                             (!staged || count < count_t'(PortDepth)));
        f_order : assert (order_wrong == '0);
        f_stage_lead : assert (!staged || lead[count] >= time_t'(Lead - 1));
        f_last : assert (total == '0 || last_time_q[p] == entry_time[total-1'b1]);
        f_last_shown : assert (total != '0 || !ev_valid[p] || last_time_q[p] == timer_q);
      end
    end
  end

  for (genvar p = PUSH_PORTS; p < Ports; p++) begin : g_unused
    always_comb begin
      if (rst_n) begin
        f_unused : assert (queued_q[p] == '0 && u_dut.count_q[p] == '0 && !ev_valid[p] &&
                           !u_dut.write[p]);
      end
    end
  end

  // a watched event still held, and its entry or the stage that holds it
  logic first_held;
  logic second_held;
  logic [SlotWidth-1:0] first_offset;
  logic [SlotWidth-1:0] second_offset;
  logic first_staged;
  logic second_staged;
  logic first_entry_wrong;
  logic second_entry_wrong;

  assign first_held = first_valid_q && !first_leaves;
  assign second_held = second_valid_q && !second_leaves;
  assign first_offset = SlotWidth'(first_ahead_q - count_t'(ev_valid[first_port_q]));
  assign second_offset = SlotWidth'(second_ahead_q - count_t'(ev_valid[second_port_q]));
  assign first_staged = u_dut.write[first_port_q] &&
      first_ahead_q - count_t'(ev_valid[first_port_q]) == count_t'(u_dut.count_q[first_port_q]);
  assign second_staged = u_dut.write[second_port_q] &&
      second_ahead_q - count_t'(ev_valid[second_port_q]) == count_t'(u_dut.count_q[second_port_q]);

  // The lookups run over the pushed ports only, which keeps the proof small.
  always_comb begin
    first_entry_wrong = 1'b0;
    second_entry_wrong = 1'b0;
    for (int unsigned p = 0; p < PUSH_PORTS; p++) begin
      for (int unsigned e = 0; e < PortDepth; e++) begin
        if (first_port_q == PortWidth'(p) && !first_staged &&
            u_dut.head_q[p] + first_offset == SlotWidth'(e)) begin
          first_entry_wrong = u_dut.entry_time_q[p][e] != first_time_q ||
              u_dut.entry_mask_q[p][e] != first_mask_q || u_dut.entry_code_q[p][e] != first_code_q;
        end
        if (second_port_q == PortWidth'(p) && !second_staged &&
            u_dut.head_q[p] + second_offset == SlotWidth'(e)) begin
          second_entry_wrong = u_dut.entry_time_q[p][e] != second_time_q ||
              u_dut.entry_mask_q[p][e] != second_mask_q ||
              u_dut.entry_code_q[p][e] != second_code_q;
        end
      end
    end
    if (first_staged) begin
      first_entry_wrong = u_dut.stage_time_q != first_time_q ||
          u_dut.stage_mask_q != first_mask_q || u_dut.stage_code_q != first_code_q;
    end
    if (second_staged) begin
      second_entry_wrong = u_dut.stage_time_q != second_time_q ||
          u_dut.stage_mask_q != second_mask_q || u_dut.stage_code_q != second_code_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      f_first_place : assert (!first_valid_q || (32'(first_port_q) < PUSH_PORTS &&
                              first_ahead_q < queued_q[first_port_q]));
      f_first_entry : assert (!first_held || !first_entry_wrong);
      f_second_place : assert (!second_valid_q || (32'(second_port_q) < PUSH_PORTS &&
                               second_ahead_q < queued_q[second_port_q]));
      f_second_entry : assert (!second_held || !second_entry_wrong);
    end
  end

  // the watched events leave
  always_comb begin
    if (rst_n) begin
      c_both_watched : cover (first_leaves && second_valid_q && second_port_q == first_port_q);
      c_port_full : cover (events.full[0] && events.full[1]);
      c_flush_after_shown : cover (events.flush && ev_valid != '0 && any_queued);
    end
  end
endmodule
