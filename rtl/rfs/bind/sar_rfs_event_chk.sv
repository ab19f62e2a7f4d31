module sar_rfs_event_chk
  import sar_rfs_pkg::*;
#(
    localparam int unsigned SlotWidth  = $clog2(PortDepth),
    localparam int unsigned CountWidth = $clog2(PortDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic push,
    input logic [PortWidth-1:0] port,
    input time_t event_time,
    input logic flush,
    input time_t timer,
    input logic [Ports-1:0] full,
    input logic empty,

    input logic [EventCountWidth-1:0] events,

    input logic [Ports-1:0] ev_valid,
    input logic [Ports*MaskWidth-1:0] ev_mask,
    input logic [Ports*CodeWidth-1:0] ev_code,

    input time_t entry_time[Ports][PortDepth],
    input logic [SlotWidth-1:0] head[Ports],
    input logic [SlotWidth-1:0] tail[Ports],
    input logic [CountWidth-1:0] count[Ports],
    input logic [Ports-1:0] release_event,
    input logic stage_valid,
    input logic [PortWidth-1:0] stage_port,
    input time_t stage_time
);

  time_t ahead;
  logic [EventCountWidth-1:0] valid_count;
  logic [Ports-1:0] held;

  assign ahead = event_time - timer;

  always_comb begin
    valid_count = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      valid_count = valid_count + EventCountWidth'(ev_valid[p]);
      held[p] = count[p] != '0 || (stage_valid && stage_port == PortWidth'(p));
    end
  end

  // enqueue
  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full[port])
  else $error("push to full port %0d", port);

  a_push_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> ahead >= time_t'(Lead) && ahead <= time_t'(Horizon))
  else $error("push to port %0d for time %0d at timer %0d", port, event_time, timer);

  a_push_flush_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && flush))
  else $error("push and flush in one cycle");

  // the timer must count while anything is held, or held times lose their meaning
  a_timer_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !flush |=> timer == $past(
      timer
  ) + 1'b1)
  else $error("timer %0d held or jumped with events queued", timer);

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (held == '0))
  else $error("empty %b with ports holding %b", empty, held);

  a_events_counted :
  assert property (@(posedge clk) disable iff (!rst_n) events == valid_count)
  else $error("counted %0d events with ev_valid %b", events, ev_valid);

  for (genvar p = 0; p < Ports; p++) begin : g_port
    logic [SlotWidth-1:0] head_slot;
    logic [CountWidth-1:0] held_count;
    logic [CountWidth-1:0] written_count;
    logic staged;
    time_t head_time;
    time_t tail_time;
    time_t step;
    logic port_push;

    // a pushed entry counts as held at once and is written from the stage a cycle later
    assign staged = stage_valid && stage_port == PortWidth'(p);
    assign head_slot = head[p];
    assign held_count = count[p] + CountWidth'(staged);
    assign written_count = count[p];
    assign head_time = entry_time[p][head[p]];
    assign tail_time = staged ? stage_time : entry_time[p][tail[p]-1'b1];
    assign step = event_time - tail_time;
    assign port_push = push && port == PortWidth'(p);

    // past values are kept in registers of their own, because Verilator does not build $past of
    // an unpacked array element and mixes up $past of a signal local to a generate block with the
    // same signal of another iteration
    logic release_q;
    logic release_check_q;
    logic count_check_q;
    time_t head_time_q;
    logic [SlotWidth-1:0] head_slot_q;
    logic [CountWidth-1:0] count_next_q;

    always_ff @(posedge clk) begin
      release_q <= release_event[p];
      release_check_q <= rst_n && release_event[p];
      count_check_q <= rst_n && !flush;
      head_time_q <= head_time;
      head_slot_q <= head_slot;
      count_next_q <= written_count + CountWidth'(staged) - CountWidth'(release_event[p]);
    end

    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held_count <= CountWidth'(PortDepth))
    else $error("port %0d holds %0d entries", p, held_count);

    a_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        full[p] == (held_count == CountWidth'(PortDepth)))
    else $error("port %0d full %b with %0d entries", p, full[p], held_count);

    a_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
        tail[p] - head[p] == written_count[SlotWidth-1:0])
    else $error("port %0d pointers %0d, %0d with %0d entries", p, head[p], tail[p], count[p]);

    a_strictly_increasing :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_push && held[p] |-> step >= 1 && step <= time_t'(Horizon))
    else $error("port %0d time %0d pushed after %0d", p, event_time, tail_time);

    // release only the head, only at its time, never from an empty port or in a flush
    a_release_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_event[p] |-> written_count != '0 && !flush && head_time == timer + 1'b1)
    else $error("port %0d released time %0d at timer %0d", p, head_time, timer);

    a_release_shows :
    assert property (@(posedge clk) disable iff (!rst_n) release_event[p] |=> ev_valid[p])
    else $error("port %0d release not shown", p);

    a_valid_from_release :
    assert property (@(posedge clk) disable iff (!rst_n) ev_valid[p] |-> release_q)
    else $error("port %0d ev_valid without a release", p);

    a_valid_at_time :
    assert property (@(posedge clk) disable iff (!rst_n) release_check_q |-> timer == head_time_q)
    else $error("port %0d event shown at timer %0d", p, timer);

    a_release_pops :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_check_q |-> head_slot == head_slot_q + 1'b1)
    else $error("port %0d head not advanced by its release", p);

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_check_q |-> written_count == count_next_q)
    else $error("port %0d count %0d does not follow its pushes and releases", p, count[p]);

    a_flush_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush |=> count[p] == '0 && !stage_valid && !ev_valid[p])
    else $error("port %0d not cleared by a flush", p);

    a_zero_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ev_valid[p] |-> ev_mask[MaskWidth*p+:MaskWidth] == '0 &&
        ev_code[CodeWidth*p+:CodeWidth] == '0)
    else $error("port %0d mask or code set without ev_valid", p);

    // every held entry lies within the horizon, so the exact compare never misses it
    for (genvar s = 0; s < PortDepth; s++) begin : g_slot
      logic  occupied;
      time_t lead;
      assign occupied = (SlotWidth'(s) - head[p]) < written_count[SlotWidth-1:0] ||
          written_count == CountWidth'(PortDepth);
      assign lead = entry_time[p][s] - timer;

      a_horizon :
      assert property (@(posedge clk) disable iff (!rst_n)
          occupied |-> lead >= 1 && lead <= time_t'(Horizon))
      else $error("port %0d slot %0d time %0d at timer %0d", p, s, entry_time[p][s], timer);
    end
  end

endmodule
