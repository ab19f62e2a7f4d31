`timescale 1ns / 1ps

module tb_rfs_gate;

  localparam time Period = 2;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned Ports = 16;
  localparam logic [31:0] IdValue = 32'h5246_5331;

  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCtrl = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegIrqStatus = 16'h0018;
  localparam logic [15:0] RegHaltTimeLo = 16'h001C;
  localparam logic [15:0] RegCntEvents = 16'h0040;
  localparam logic [15:0] ProgramBase = 16'h8000;

  localparam logic [31:0] CtrlStart = 32'h0000_0001;
  localparam logic [31:0] StatusStateMask = 32'h0000_0003;
  localparam logic [31:0] StatusCauseMask = 32'h0000_0070;
  localparam logic [1:0] StateStopped = 2'd0;
  localparam logic [1:0] StateDraining = 2'd2;
  localparam logic [2:0] CauseHalt = 3'd1;

  typedef struct {
    int unsigned port;
    int unsigned time_value;
    logic [31:0] mask;
    logic [7:0]  code;
  } event_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_iq_tvalid = 1'b0;
  logic s_iq_tready;
  logic [63:0] s_iq_tdata = '0;

  logic m_syn_x_tvalid;
  logic m_syn_x_tready = 1'b1;
  logic [127:0] m_syn_x_tdata;
  logic m_syn_z_tvalid;
  logic m_syn_z_tready = 1'b1;
  logic [127:0] m_syn_z_tdata;

  logic s_rec_x_tvalid = 1'b0;
  logic s_rec_x_tready;
  logic [255:0] s_rec_x_tdata = '0;
  logic s_rec_x_tlast = 1'b0;
  logic s_rec_z_tvalid = 1'b0;
  logic s_rec_z_tready;
  logic [255:0] s_rec_z_tdata = '0;
  logic s_rec_z_tlast = 1'b0;

  logic [15:0] ev_valid;
  logic [511:0] ev_mask;
  logic [127:0] ev_code;
  logic trig_in = 1'b0;
  logic irq;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic read_done;
  bit out_of_reset = 1'b0;
  bit started = 1'b0;
  int unsigned cycle = 0;
  int unsigned start_cycle = 0;
  int unsigned errors = 0;
  int unsigned seen = 0;
  event_t expected[$];

  sar_rfs dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_iq_tvalid(s_iq_tvalid),
      .s_iq_tready(s_iq_tready),
      .s_iq_tdata(s_iq_tdata),
      .m_syn_x_tvalid(m_syn_x_tvalid),
      .m_syn_x_tready(m_syn_x_tready),
      .m_syn_x_tdata(m_syn_x_tdata),
      .m_syn_z_tvalid(m_syn_z_tvalid),
      .m_syn_z_tready(m_syn_z_tready),
      .m_syn_z_tdata(m_syn_z_tdata),
      .s_rec_x_tvalid(s_rec_x_tvalid),
      .s_rec_x_tready(s_rec_x_tready),
      .s_rec_x_tdata(s_rec_x_tdata),
      .s_rec_x_tlast(s_rec_x_tlast),
      .s_rec_z_tvalid(s_rec_z_tvalid),
      .s_rec_z_tready(s_rec_z_tready),
      .s_rec_z_tdata(s_rec_z_tdata),
      .s_rec_z_tlast(s_rec_z_tlast),
      .ev_valid(ev_valid),
      .ev_mask(ev_mask),
      .ev_code(ev_code),
      .trig_in(trig_in),
      .irq(irq),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  always #(Period / 2) clk = ~clk;

  assign read_done = psel === 1'b1 && penable === 1'b1 && pwrite === 1'b0 && pready === 1'b1;

  // rising edges so far, sampled between edges
  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [63:0] event_instruction(input int unsigned port, input logic [7:0] code,
                                                    input logic [31:0] mask,
                                                    input logic [15:0] delay);
    return {4'd1, port[3:0], code, mask, delay};
  endfunction

  function automatic logic [63:0] wait_instruction(input logic [31:0] delay);
    return {4'd2, 28'd0, delay};
  endfunction

  function automatic logic [63:0] halt_instruction();
    return {4'd9, 60'd0};
  endfunction

  // Inputs change after the rising edge and outputs are sampled at the falling edge, so that
  // the zero-delay netlist never races the testbench.
  task automatic apb_access(input bit write, input logic [15:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error,
                            output int unsigned done_cycle);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? data : '0;
    pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      @(posedge clk);
    end
    read_data = prdata;
    error = pslverr;
    done_cycle = cycle;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    pstrb <= 4'h0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    int unsigned done_cycle;
    apb_access(1'b1, address, data, unused, error, done_cycle);
    if (error !== 1'b0) begin
      $error("write %h to %h: pslverr %b", data, address, error);
      errors++;
    end
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    logic error;
    int unsigned done_cycle;
    apb_access(1'b0, address, '0, data, error, done_cycle);
    if (error !== 1'b0) begin
      $error("read of %h: pslverr %b", address, error);
      errors++;
    end
  endtask

  task automatic check_read(input string name, input logic [15:0] address, input logic [31:0] mask,
                            input logic [31:0] value);
    logic [31:0] data;
    apb_read(address, data);
    if ((data & mask) !== value) begin
      $error("%s read %h, expected %h under mask %h", name, data, value, mask);
      errors++;
    end
  endtask

  task automatic load_program(input logic [63:0] instructions[]);
    foreach (instructions[a]) begin
      apb_write(ProgramBase + 16'(8 * a), instructions[a][31:0]);
      apb_write(ProgramBase + 16'(8 * a + 4), instructions[a][63:32]);
    end
  endtask

  task automatic wait_from_start(input int unsigned cycles);
    while (cycle - start_cycle < cycles) @(posedge clk);
  endtask

  // control outputs known from the first cycle after reset
  always @(negedge clk) begin
    if (out_of_reset && $isunknown(
            {
              s_iq_tready,
              s_rec_x_tready,
              s_rec_z_tready,
              m_syn_x_tvalid,
              m_syn_z_tvalid,
              ev_valid,
              irq,
              pready,
              pslverr
            }
        )) begin
      $error("cycle %0d: unknown control: iq %b rec %b %b syn %b %b ev %b irq %b ready %b err %b",
             cycle, s_iq_tready, s_rec_x_tready, s_rec_z_tready, m_syn_x_tvalid, m_syn_z_tvalid,
             ev_valid, irq, pready, pslverr);
      errors++;
    end
    if (out_of_reset && read_done && $isunknown(prdata)) begin
      $error("cycle %0d: prdata unknown in a read of %h: %h", cycle, paddr, prdata);
      errors++;
    end
  end

  // events against the hand-worked list, in cycles from the start
  always @(negedge clk) begin
    if (out_of_reset) begin
      if (m_syn_x_tvalid === 1'b1 || m_syn_z_tvalid === 1'b1) begin
        $error("cycle %0d: round beat valid %b %b with no ROUND in the program", cycle,
               m_syn_x_tvalid, m_syn_z_tvalid);
        errors++;
      end
      for (int unsigned p = 0; p < Ports; p++) begin
        if (ev_valid[p] !== 1'b1) begin
          if (ev_mask[32*p+:32] !== '0 || ev_code[8*p+:8] !== '0) begin
            $error("cycle %0d: port %0d idle with mask %h code %h", cycle, p, ev_mask[32*p+:32],
                   ev_code[8*p+:8]);
            errors++;
          end
        end else begin
          automatic int match = -1;
          automatic int unsigned timer_value = cycle - start_cycle - 1;
          foreach (expected[k]) begin
            if (match < 0 && expected[k].port == p) match = k;
          end
          if (!started || match < 0) begin
            $error("cycle %0d: event on port %0d not expected, mask %h code %h", cycle, p,
                   ev_mask[32*p+:32], ev_code[8*p+:8]);
            errors++;
          end else begin
            if (timer_value != expected[match].time_value ||
                ev_mask[32*p+:32] !== expected[match].mask ||
                ev_code[8*p+:8] !== expected[match].code) begin
              $error("port %0d: timer %0d mask %h code %h, expected timer %0d mask %h code %h", p,
                     timer_value, ev_mask[32*p+:32], ev_code[8*p+:8], expected[match].time_value,
                     expected[match].mask, expected[match].code);
              errors++;
            end
            expected.delete(match);
          end
          seen++;
        end
      end
    end
  end

  initial begin
    logic [31:0] id;
    logic [31:0] unused;
    logic error;
    logic [63:0] instructions[];
    logic [31:0] draining;

    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    out_of_reset = 1'b1;

    apb_read(RegId, id);
    if (id !== IdValue) begin
      $error("ID read %h, expected %h", id, IdValue);
      errors++;
    end

    // First issue at timer 1, one instruction per cycle. An event with time T is on its port
    // in the cycle whose timer is T, and the timer is 0 in the cycle after the start.
    instructions = new[6];
    instructions[0] = event_instruction(3, 8'h5A, 32'h1234_5678, 16'd10);
    instructions[1] = event_instruction(9, 8'hC3, 32'hDEAD_BEEF, 16'd0);
    instructions[2] = event_instruction(3, 8'h81, 32'h0000_FFFF, 16'd5);
    instructions[3] = wait_instruction(32'd100);
    instructions[4] = event_instruction(9, 8'h7E, 32'h8000_0001, 16'd2);
    instructions[5] = halt_instruction();
    load_program(instructions);
    expected.push_back('{port: 3, time_value: 10, mask: 32'h1234_5678, code: 8'h5A});
    expected.push_back('{port: 9, time_value: 10, mask: 32'hDEAD_BEEF, code: 8'hC3});
    expected.push_back('{port: 3, time_value: 15, mask: 32'h0000_FFFF, code: 8'h81});
    expected.push_back('{port: 9, time_value: 117, mask: 32'h8000_0001, code: 8'h7E});

    apb_access(1'b1, RegCtrl, CtrlStart, unused, error, start_cycle);
    started = 1'b1;
    if (error !== 1'b0) begin
      $error("start: pslverr %b", error);
      errors++;
    end

    // The HALT issues at timer 6 and the core drains until the last event leaves at timer 117.
    wait_from_start(20);
    draining = {25'd0, CauseHalt, 2'd0, StateDraining};
    check_read("STATUS while draining", RegStatus, StatusStateMask | StatusCauseMask, draining);
    wait_from_start(130);

    check_read("STATUS", RegStatus, 32'hFFFF_FFFF, 32'h0005_0110);
    check_read("HALT_TIME_LO", RegHaltTimeLo, 32'hFFFF_FFFF, 32'd6);
    check_read("CNT_EVENTS", RegCntEvents, 32'hFFFF_FFFF, 32'd4);
    check_read("IRQ_STATUS", RegIrqStatus, 32'hFFFF_FFFF, 32'h0000_0001);
    if (irq !== 1'b0) begin
      $error("irq %b with IRQ_ENABLE clear", irq);
      errors++;
    end

    if (expected.size() != 0) begin
      foreach (expected[k]) begin
        $error("event missing: port %0d timer %0d", expected[k].port, expected[k].time_value);
      end
      errors += expected.size();
    end
    if (errors == 0) $display("PASS tb_rfs_gate: %0d events", seen);
    else $display("FAIL tb_rfs_gate: %0d errors", errors);
    $finish;
  end

endmodule
