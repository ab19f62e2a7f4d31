module sar_rfs_csr_chk
  import sar_rfs_pkg::*;
#(
    localparam int unsigned StepWidth = MissingWidth
) (
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic irq,

    input core_state_e state,
    input logic start,
    input logic stop,
    input logic clear_errors,
    input logic frame_clear,
    input logic counter_clear,
    input logic readout_en,
    input logic program_req,
    input logic table_req,
    input logic group_we,

    input logic [IrqBits-1:0] irq_enable,
    input logic [IrqBits-1:0] irq_status,
    input logic [IrqBits-1:0] irq_set,
    input logic [StepWidth-1:0] step[Counters],
    input logic [CounterWidth-1:0] count[Counters]
);

  localparam logic [ApbAddrWidth-1:0] TableEnd = RegTable + ApbAddrWidth'(8 * Qubits);

  logic setup;
  logic access;
  logic window;

  assign setup  = psel && !penable;
  assign access = psel && penable;
  assign window = paddr >= RegProgram || (paddr >= RegTable && paddr < TableEnd);

  // requester side of the protocol
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("penable without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("setup phase not followed by its access phase");

  a_wait_holds :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("access phase left or changed during a wait state");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(
      setup
  ) || $past(
      access && !pready
  ))
  else $error("access phase without its setup phase");

  // completer side
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("pready in reset");

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access)
  else $error("pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("pslverr without pready");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0)
  else $error("read with pslverr returned %h", prdata);

  a_window_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !pwrite && window |=> !pready ##1 pready)
  else $error("window read at %h without exactly one wait state", paddr);

  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) setup && (pwrite || !window) |=> pready)
  else $error("access at %h not completed in its first access cycle", paddr);

  // control pulses come from accepted CTRL writes only
  a_start_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == StateStopped)
  else $error("start pulse in state %s", state.name());

  a_stop_active :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> state != StateStopped)
  else $error("stop pulse while stopped");

  a_pulse_in_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      start || stop || clear_errors || frame_clear || counter_clear |->
      pready && pwrite && !pslverr && paddr[ApbAddrWidth-1:2] == RegCtrl[ApbAddrWidth-1:2])
  else $error("control pulse outside an accepted CTRL write");

  a_pulse_single :
  assert property (@(posedge clk) disable iff (!rst_n) start || stop |=> !start && !stop)
  else $error("start or stop longer than one cycle");

  // windows open only in their state
  a_program_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      program_req |-> access && state == StateStopped)
  else $error("program window request outside a stopped access");

  a_table_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) table_req |-> access && !readout_en)
  else $error("table window request with readout enabled");

  a_group_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_we |-> pready && !pslverr && pstrb == '1 && state == StateStopped)
  else $error("group write outside a stopped full-word write");

  // sticky status and interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq == $past(
      (irq_status & irq_enable) != '0
  ))
  else $error("irq %b does not follow its status", irq);

  for (genvar b = 0; b < IrqBits; b++) begin : g_irq
    a_status_set :
    assert property (@(posedge clk) disable iff (!rst_n) irq_set[b] |=> irq_status[b])
    else $error("status bit %0d not set", b);
  end

  // counters count up and saturate, and only COUNTER_CLEAR brings them down
  for (genvar i = 0; i < Counters; i++) begin : g_counter
    logic [StepWidth-1:0] counter_step;
    logic [CounterWidth-1:0] value;
    logic [CounterWidth:0] sum;

    assign counter_step = step[i];
    assign value = count[i];
    assign sum = {1'b0, value} + (CounterWidth + 1)'(counter_step);

    // past values are kept in registers of their own, because Verilator mixes up $past of a
    // signal local to a generate block with the same signal of another iteration
    logic [CounterWidth-1:0] value_q;
    logic [CounterWidth-1:0] value_next_q;
    logic value_check_q;

    always_ff @(posedge clk) begin
      value_check_q <= rst_n && !counter_clear;
      value_q <= value;
      value_next_q <= sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
    end

    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n) value_check_q |-> value == value_next_q)
    else $error("counter %0d is %h", i, value);

    a_counter_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) value_check_q |-> value >= value_q)
    else $error("counter %0d decreased without a clear", i);

    a_counter_saturated :
    assert property (@(posedge clk) disable iff (!rst_n)
        !counter_clear && value == '1 |=> value == '1)
    else $error("counter %0d left saturation", i);

    a_counter_clear :
    assert property (@(posedge clk) disable iff (!rst_n) counter_clear |=> value == '0)
    else $error("counter %0d not cleared", i);
  end

endmodule
