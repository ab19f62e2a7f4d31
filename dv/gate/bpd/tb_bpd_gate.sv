`timescale 1ns / 1ps

`ifndef BPD_CHECK_TYPE
`define BPD_CHECK_TYPE 0
`endif

module tb_bpd_gate;

  localparam int unsigned CheckType = `BPD_CHECK_TYPE;
  localparam time Period = 2;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RecordTimeout = 2000;
  localparam int unsigned CycleLimit = 5000;
  localparam int unsigned ErrorLimit = 20;
  localparam logic [31:0] IdValue = 32'h5342_5044;

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegCntWindows = 12'h030;
  localparam logic [11:0] RegCntConverged = 12'h034;
  localparam logic [11:0] RegCntFailed = 12'h038;
  localparam logic [11:0] RegCntBeats = 12'h044;
  localparam logic [11:0] RegLatLast = 12'h048;
  localparam logic [11:0] RegLatMax = 12'h04C;
  localparam logic [11:0] RegIrqStatus = 12'h050;
  localparam logic [11:0] RegHistIter1 = 12'h084;
  localparam logic [11:0] RegHistIter2 = 12'h088;
  localparam logic [11:0] RegObsMask = 12'h100;
  localparam int unsigned ObsStride = 'h20;

  localparam int unsigned FinalFlagBit = 84;

  // data error on right qubit R(5, 2), its three checks of each type from the edge table
  localparam int unsigned ErrorQubit = 104;
  localparam int unsigned ErrorObservable = 5;
  localparam int unsigned ErrorChecks[2][3] = '{'{35, 26, 20}, '{50, 33, 34}};
  localparam int unsigned MeasCheck = 17;

  typedef struct {
    logic [143:0] flips;
    logic [11:0]  observables;
    logic [31:0]  first;
    logic [4:0]   rounds;
    logic         failed;
    logic         final_window;
    logic         last;
    logic [1:0]   cause;
    logic [3:0]   leg;
    logic [5:0]   iteration;
    logic [47:0]  reserved;
  } record_t;

  typedef struct {
    logic [255:0] data;
    logic last;
    int unsigned valid_cycle;
    int unsigned taken_cycle;
  } taken_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [127:0] s_axis_tdata = '0;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b1;
  logic [255:0] m_axis_tdata;
  logic m_axis_tlast;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic read_done;
  bit out_of_reset = 1'b0;
  bit record_waiting = 1'b0;
  logic [255:0] waiting_data;
  int unsigned waiting_since = 0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  taken_t taken[$];

  sar_bpd dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  always #(Period / 2) clk = ~clk;

  assign read_done = psel === 1'b1 && penable === 1'b1 && pwrite === 1'b0 && pready === 1'b1;

  // rising edges so far, sampled between edges
  always @(posedge clk) cycle <= cycle + 1;

  task automatic finish_test();
    if (errors == 0) begin
      $display("PASS tb_bpd_gate check type %0d: %0d records, %0d cycles", CheckType,
               taken.size(), cycle);
    end else begin
      $display("FAIL tb_bpd_gate check type %0d: %0d errors", CheckType, errors);
    end
    $finish;
  endtask

  // A netlist that leaves a ready unknown would stall the test, so the run is cut short.
  always @(posedge clk) begin
    if (cycle >= CycleLimit || errors >= ErrorLimit) begin
      if (cycle >= CycleLimit) begin
        $error("no result after %0d cycles", CycleLimit);
        errors++;
      end
      finish_test();
    end
  end

  function automatic record_t unpack(input logic [255:0] data);
    record_t r;
    r.flips = data[143:0];
    r.observables = data[155:144];
    r.first = data[187:156];
    r.rounds = data[192:188];
    r.failed = data[193];
    r.final_window = data[194];
    r.last = data[195];
    r.cause = data[197:196];
    r.leg = data[201:198];
    r.iteration = data[207:202];
    r.reserved = data[255:208];
    return r;
  endfunction

  // Inputs change after the rising edge and outputs are sampled at the falling edge, so that
  // the zero-delay netlist never races the testbench.
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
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
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    pstrb <= 4'h0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, address, data, unused, error);
    if (error !== 1'b0) begin
      $error("write %h to %h: pslverr %b", data, address, error);
      errors++;
    end
  endtask

  task automatic check_read(input string name, input logic [11:0] address,
                            input logic [31:0] value);
    logic [31:0] data;
    logic error;
    apb_access(1'b0, address, '0, data, error);
    if (error !== 1'b0 || data !== value) begin
      $error("%s read %h pslverr %b, expected %h", name, data, error, value);
      errors++;
    end
  endtask

  // one run of back-to-back beats from index 0, the final-round flag on the last
  task automatic send_run(input logic [71:0] rows[], output int unsigned last_cycle);
    foreach (rows[r]) begin
      @(posedge clk);
      s_axis_tvalid <= 1'b1;
      s_axis_tdata <= '0;
      s_axis_tdata[71:0] <= rows[r];
      s_axis_tdata[FinalFlagBit] <= r == rows.size() - 1;
      s_axis_tdata[127:96] <= r;
      forever begin
        @(negedge clk);
        if (s_axis_tready === 1'b1) break;
        @(posedge clk);
      end
      last_cycle = cycle;
    end
    @(posedge clk);
    s_axis_tvalid <= 1'b0;
    s_axis_tdata <= '0;
  endtask

  // Waits for the next record and holds m_axis_tready low for hold cycles of it. The record is
  // compared field by field, and its valid cycle is given from the last beat of its run.
  task automatic check_record(input string name, input record_t want, input int unsigned beat_cycle,
                              input int unsigned valid_after, input int unsigned hold);
    int unsigned count;
    record_t seen;

    count = taken.size();
    m_axis_tready <= hold == 0;
    while (!record_waiting && taken.size() == count && cycle - beat_cycle < RecordTimeout) begin
      @(posedge clk);
    end
    if (hold != 0) begin
      repeat (hold - 1) @(posedge clk);
      m_axis_tready <= 1'b1;
    end
    while (taken.size() == count && cycle - beat_cycle < RecordTimeout) @(posedge clk);
    m_axis_tready <= 1'b1;
    if (taken.size() == count) begin
      $error("%s: no record %0d cycles after the last beat", name, RecordTimeout);
      errors++;
      return;
    end

    seen = unpack(taken[count].data);
    if (seen.flips !== want.flips) begin
      $error("%s: flip mask %h, expected %h", name, seen.flips, want.flips);
      errors++;
    end
    if (seen.observables !== want.observables) begin
      $error("%s: observables %h, expected %h", name, seen.observables, want.observables);
      errors++;
    end
    if (seen.first !== want.first || seen.rounds !== want.rounds) begin
      $error("%s: first round %0d rounds %0d, expected %0d and %0d", name, seen.first, seen.rounds,
             want.first, want.rounds);
      errors++;
    end
    if (seen.failed !== want.failed || seen.cause !== want.cause) begin
      $error("%s: failed %b cause %0d, expected %b and %0d", name, seen.failed, seen.cause,
             want.failed, want.cause);
      errors++;
    end
    if (seen.final_window !== want.final_window || seen.last !== want.last ||
        taken[count].last !== want.last) begin
      $error("%s: final %b last %b tlast %b, expected final %b last %b", name, seen.final_window,
             seen.last, taken[count].last, want.final_window, want.last);
      errors++;
    end
    if (seen.leg !== want.leg || seen.iteration !== want.iteration) begin
      $error("%s: leg %0d iteration %0d, expected %0d and %0d", name, seen.leg, seen.iteration,
             want.leg, want.iteration);
      errors++;
    end
    if (seen.reserved !== '0) begin
      $error("%s: reserved bits %h", name, seen.reserved);
      errors++;
    end
    if (taken[count].valid_cycle - beat_cycle != valid_after) begin
      $error("%s: valid %0d cycles after the last beat, expected %0d", name,
             taken[count].valid_cycle - beat_cycle, valid_after);
      errors++;
    end
    check_read({name, " LAT_LAST"}, RegLatLast, taken[count].taken_cycle - beat_cycle);
  endtask

  // control outputs known from the first cycle after reset
  always @(negedge clk) begin
    if (out_of_reset && $isunknown(
            {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq}
        )) begin
      $error("cycle %0d: unknown control: s_ready %b m_valid %b m_last %b ready %b err %b irq %b",
             cycle, s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq);
      errors++;
    end
    if (out_of_reset && m_axis_tvalid === 1'b1 && $isunknown(m_axis_tdata)) begin
      $error("cycle %0d: m_axis_tdata unknown while valid: %h", cycle, m_axis_tdata);
      errors++;
    end
    if (out_of_reset && read_done && $isunknown(prdata)) begin
      $error("cycle %0d: prdata unknown in a read of %h: %h", cycle, paddr, prdata);
      errors++;
    end
  end

  // records as they are taken; a waiting record must stay valid and stable
  always @(negedge clk) begin
    if (out_of_reset) begin
      if (m_axis_tvalid === 1'b1) begin
        if (!record_waiting) begin
          record_waiting = 1'b1;
          waiting_data = m_axis_tdata;
          waiting_since = cycle;
        end else if (m_axis_tdata !== waiting_data) begin
          $error("cycle %0d: record changed while waiting: %h, was %h", cycle, m_axis_tdata,
                 waiting_data);
          errors++;
        end
        if (m_axis_tready === 1'b1) begin
          taken.push_back('{data: m_axis_tdata, last: m_axis_tlast, valid_cycle: waiting_since,
                            taken_cycle: cycle});
          record_waiting = 1'b0;
        end
      end else if (record_waiting) begin
        $error("cycle %0d: m_axis_tvalid fell before the record was taken", cycle);
        errors++;
        record_waiting = 1'b0;
      end
    end
  end

  initial begin
    logic [71:0] rows[];
    record_t want;
    int unsigned last_beat;

    // reset outputs low after the first edge, ready in the first cycle after reset
    @(posedge clk);
    repeat (ResetCycles - 1) begin
      @(negedge clk);
      if ({s_axis_tready, m_axis_tvalid, pready, irq} !== 4'b0000) begin
        $error("cycle %0d: in reset s_ready %b m_valid %b ready %b irq %b", cycle, s_axis_tready,
               m_axis_tvalid, pready, irq);
        errors++;
      end
      @(posedge clk);
    end
    rst_n <= 1'b1;
    out_of_reset = 1'b1;
    @(negedge clk);
    if (s_axis_tready !== 1'b1) begin
      $error("s_axis_tready %b in the first cycle after reset", s_axis_tready);
      errors++;
    end

    check_read("ID", RegId, IdValue);

    // A final window of R rounds with no other window pending starts in the cycle after its last
    // beat. Pass period P = 18 for R up to 6, decision n at s + nP + 3R + 8, record valid two
    // cycles after it.

    // no errors, R = 3, converges in iteration 0
    rows = new[3];
    foreach (rows[r]) rows[r] = '0;
    send_run(rows, last_beat);
    want = '{flips: '0, observables: '0, first: 0, rounds: 3, failed: 0, final_window: 1, last: 1,
             cause: 0, leg: 0, iteration: 0, reserved: '0};
    check_record("clean run", want, last_beat, 1 + 9 + 8 + 2, 0);
    repeat (20) @(posedge clk);

    // M(17, 1), R = 4: both detectors of the error send -9 to it in iteration 1, which leaves
    // its marginal at 12 - 18 and every other one positive
    rows = new[4];
    foreach (rows[r]) rows[r] = '0;
    rows[1][MeasCheck] = 1'b1;
    send_run(rows, last_beat);
    want.rounds = 4;
    want.iteration = 1;
    check_record("measurement error", want, last_beat, 1 + 18 + 12 + 8 + 2, 5);
    repeat (20) @(posedge clk);

    // E(104, 2), R = 5: its three checks measure 1 from round 2 on. Observable 5 holds qubit 104
    // and observable 11 bits 143:128, which no correction touches.
    apb_write(RegObsMask + 12'(ObsStride * ErrorObservable + 4 * (ErrorQubit / 32)),
              32'h1 << (ErrorQubit % 32));
    apb_write(RegObsMask + 12'(ObsStride * 11 + 16), 32'h0000_FFFF);
    rows = new[5];
    foreach (rows[r]) begin
      rows[r] = '0;
      if (r >= 2) begin
        for (int k = 0; k < 3; k++) rows[r][ErrorChecks[CheckType][k]] = 1'b1;
      end
    end
    send_run(rows, last_beat);
    want.flips = '0;
    want.flips[ErrorQubit] = 1'b1;
    want.observables = 12'h1 << ErrorObservable;
    want.rounds = 5;
    check_record("data error", want, last_beat, 1 + 18 + 15 + 8 + 2, 0);
    repeat (20) @(posedge clk);

    check_read("STATUS", RegStatus, 32'h0000_0000);
    check_read("CNT_WINDOWS", RegCntWindows, 32'd3);
    check_read("CNT_CONVERGED", RegCntConverged, 32'd3);
    check_read("CNT_FAILED", RegCntFailed, 32'd0);
    check_read("CNT_BEATS", RegCntBeats, 32'd12);
    check_read("LAT_MAX", RegLatMax, 32'd46);
    check_read("HIST_ITER1", RegHistIter1, 32'd1);
    check_read("HIST_ITER2", RegHistIter2, 32'd2);
    check_read("IRQ_STATUS", RegIrqStatus, 32'h0000_0001);
    if (irq !== 1'b0) begin
      $error("irq %b with IRQ_ENABLE clear", irq);
      errors++;
    end
    if (taken.size() != 3) begin
      $error("%0d records taken, expected 3", taken.size());
      errors++;
    end

    finish_test();
  end

endmodule
