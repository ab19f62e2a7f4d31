module sar_rfs_event
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sar_rfs_evq_if.queue events,
    sar_rfs_cnt_if.event_queue counters,

    output logic [          Ports-1:0] ev_valid,
    output logic [Ports*MaskWidth-1:0] ev_mask,
    output logic [Ports*CodeWidth-1:0] ev_code
);

  localparam int unsigned SlotWidth = $clog2(PortDepth);
  localparam int unsigned CountWidth = $clog2(PortDepth + 1);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;

  // queue entries, data only
  time_t entry_time_q[Ports][PortDepth];
  logic [MaskWidth-1:0] entry_mask_q[Ports][PortDepth];
  logic [CodeWidth-1:0] entry_code_q[Ports][PortDepth];

  slot_t head_q[Ports];
  slot_t tail_q[Ports];
  count_t count_q[Ports];

  // the pushed entry waits one cycle in a stage before it is written to its port
  logic stage_valid_q;
  logic [PortWidth-1:0] stage_port_q;
  time_t stage_time_q;
  logic [MaskWidth-1:0] stage_mask_q;
  logic [CodeWidth-1:0] stage_code_q;

  time_t release_time;
  time_t head_time[Ports];
  logic [Ports-1:0] write;
  logic [Ports-1:0] held;
  logic [Ports-1:0] release_event;
  logic [EventCountWidth-1:0] release_count;
  logic [EventCountWidth-1:0] event_count_q;

  // An entry is released at the end of the cycle before its time, so that the registered output
  // shows it in the cycle whose timer value equals its time. A push lies at least Lead cycles
  // ahead, so an entry is always written before it can be released.
  assign release_time = events.timer + 1'b1;

  // The push is staged for one cycle, because the issue decision of the core comes late and the
  // queue writes fan out to every entry. Full and empty count the staged entry, so they still
  // hold from the cycle after the issue.
  always_ff @(posedge clk) begin
    if (!rst_n || events.flush) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= events.push;
    end
  end

  always_ff @(posedge clk) begin
    if (events.push) begin
      stage_port_q <= events.port;
      stage_time_q <= events.event_time;
      stage_mask_q <= events.mask;
      stage_code_q <= events.code;
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port
    assign write[p] = stage_valid_q && stage_port_q == PortWidth'(p);
    assign held[p] = count_q[p] != '0 || write[p];
    assign head_time[p] = entry_time_q[p][head_q[p]];
    assign release_event[p] = count_q[p] != '0 && head_time[p] == release_time && !events.flush;

    always_ff @(posedge clk) begin
      if (write[p]) begin
        entry_time_q[p][tail_q[p]] <= stage_time_q;
        entry_mask_q[p][tail_q[p]] <= stage_mask_q;
        entry_code_q[p][tail_q[p]] <= stage_code_q;
      end
    end

    // pointers and fill level
    always_ff @(posedge clk) begin
      if (!rst_n || events.flush) begin
        head_q[p]  <= '0;
        tail_q[p]  <= '0;
        count_q[p] <= '0;
      end else begin
        if (write[p]) begin
          tail_q[p] <= tail_q[p] + 1'b1;
        end
        if (release_event[p]) begin
          head_q[p] <= head_q[p] + 1'b1;
        end
        if (write[p] && !release_event[p]) begin
          count_q[p] <= count_q[p] + 1'b1;
        end else if (release_event[p] && !write[p]) begin
          count_q[p] <= count_q[p] - 1'b1;
        end
      end
    end

    // output register, zero while not valid
    always_ff @(posedge clk) begin
      if (!rst_n || !release_event[p]) begin
        ev_valid[p] <= 1'b0;
        ev_mask[MaskWidth*p+:MaskWidth] <= '0;
        ev_code[CodeWidth*p+:CodeWidth] <= '0;
      end else begin
        ev_valid[p] <= 1'b1;
        ev_mask[MaskWidth*p+:MaskWidth] <= entry_mask_q[p][head_q[p]];
        ev_code[CodeWidth*p+:CodeWidth] <= entry_code_q[p][head_q[p]];
      end
    end

    assign events.full[p] = count_q[p] == count_t'(PortDepth) ||
        (count_q[p] == count_t'(PortDepth - 1) && write[p]);
  end

  assign events.empty = held == '0;

  // events on the ports, counted in the cycle they show
  always_comb begin
    release_count = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      release_count = release_count + EventCountWidth'(release_event[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_count_q <= '0;
    end else begin
      event_count_q <= release_count;
    end
  end

  assign counters.events = event_count_q;

endmodule
