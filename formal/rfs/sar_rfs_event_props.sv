module sar_rfs_event_props
  import sar_rfs_pkg::*;
#(
    localparam int unsigned SlotWidth  = $clog2(PortDepth + 1),
    localparam int unsigned EntryWidth = TimeWidth + MaskWidth + CodeWidth
) (
    input logic clk,
    input logic rst_n,

    input logic push,
    input logic [PortWidth-1:0] port,
    input logic [MaskWidth-1:0] mask,
    input logic [CodeWidth-1:0] code,
    input time_t event_time,
    input logic flush,
    input time_t timer,
    input logic [Ports-1:0] full,
    input logic empty,

    input logic [Ports-1:0] ev_valid,
    input logic [Ports*MaskWidth-1:0] ev_mask,
    input logic [Ports*CodeWidth-1:0] ev_code
);

  // every event of each port that has not left, oldest first
  logic [EntryWidth-1:0] pushed_q[Ports][PortDepth+1];
  logic [SlotWidth-1:0] queued_q[Ports];

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < Ports; p++) begin
      logic [SlotWidth-1:0] kept;

      kept = queued_q[p] - SlotWidth'(ev_valid[p] && queued_q[p] != '0);
      if (ev_valid[p] && queued_q[p] != '0) begin
        for (int unsigned i = 0; i < PortDepth; i++) begin
          pushed_q[p][i] <= pushed_q[p][i+1];
        end
      end
      if (push && port == PortWidth'(p) && 32'(kept) <= PortDepth) begin
        pushed_q[p][kept] <= {event_time, mask, code};
      end
      if (!rst_n || flush) begin
        queued_q[p] <= '0;
      end else begin
        queued_q[p] <= kept + SlotWidth'(push && port == PortWidth'(p));
      end
    end
  end

  logic [Ports-1:0] stray;
  logic [Ports-1:0] wrong_event;
  logic [Ports-1:0] missed;
  logic [Ports-1:0] held;

  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      stray[p] = ev_valid[p] && queued_q[p] == '0;
      wrong_event[p] = ev_valid[p] && queued_q[p] != '0 && pushed_q[p][0] !=
          {timer, ev_mask[MaskWidth*p+:MaskWidth], ev_code[CodeWidth*p+:CodeWidth]};
      missed[p] = queued_q[p] != '0 && !ev_valid[p] &&
          pushed_q[p][0][EntryWidth-1-:TimeWidth] == timer;
      held[p] = queued_q[p] > SlotWidth'(ev_valid[p]);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_no_stray :
  assert property (stray == '0)
  else $error("event on ports %b with nothing pushed", stray);

  a_leaves_as_pushed :
  assert property (wrong_event == '0)
  else $error("event on ports %b is not the oldest pushed, or not at its time", wrong_event);

  a_leaves_at_time :
  assert property (missed == '0)
  else $error("event of ports %b missed its time %0d", missed, timer);

  a_flush_discards :
  assert property (flush |=> ev_valid == '0)
  else $error("event on a port in the cycle after a flush");

  a_empty_exact :
  assert property (empty == (held == '0))
  else $error("empty %b with ports holding %b", empty, held);

  for (genvar p = 0; p < Ports; p++) begin : g_port
    a_full_exact :
    assert property (full[p] == (32'(queued_q[p]) - 32'(ev_valid[p]) == PortDepth))
    else $error("port %0d full %b with %0d held", p, full[p], queued_q[p]);
  end

endmodule
