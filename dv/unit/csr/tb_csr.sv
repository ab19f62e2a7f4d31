module tb_csr;
  import sar_pkg::*;

  localparam int unsigned MaxCycles = 200_000;
  localparam int unsigned Words = 32;
  localparam int unsigned Events = 8;
  localparam time Period = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrWidth-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycles = 0;

  sar_csr_if csr ();

  sar_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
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
      .csr(csr.csr)
  );

  always #(Period / 2) clk = !clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > MaxCycles) begin
      $error("watchdog: %0d cycles", cycles);
      $finish;
    end
  end

  // reference model, written from the register description
  logic [15:0] m_budget;
  logic [31:0] m_weights;
  logic m_budget_pending;
  logic m_weights_pending;
  logic [3:0] m_generation;
  logic [3:0] m_hist_shift;
  logic [31:0] m_event[Events];
  logic [31:0] m_hist[HistBins];
  logic [15:0] m_lat_last;
  logic [15:0] m_lat_max;

  function automatic logic [31:0] sat_inc(logic [31:0] value);
    return (value == 32'hFFFF_FFFF) ? value : value + 1;
  endfunction

  function automatic int unsigned bin_of(logic [15:0] latency, logic [3:0] shift);
    int unsigned shifted;
    shifted = int'(latency) >> shift;
    return (shifted > 15) ? 15 : shifted;
  endfunction

  function automatic logic [31:0] status_now();
    logic [31:0] value;
    value = '0;
    value[0] = csr.resync;
    value[1] = csr.run_open;
    value[2] = csr.win_open;
    value[3] = csr.win_ready;
    value[4] = m_weights_pending;
    value[5] = m_budget_pending;
    value[11:8] = m_generation;
    value[13:12] = csr.slots_held;
    value[17:16] = csr.queued;
    return value;
  endfunction

  function automatic logic [31:0] expected_read(logic [ApbAddrWidth-1:0] addr);
    int unsigned w;
    w = int'(addr) >> 2;
    case (w)
      0: return 32'h5355_4644;
      1: return {20'd0, m_hist_shift, 8'd0};
      2: return status_now();
      3: return {16'd0, m_budget};
      4: return m_weights;
      5: return csr.active_weights;
      6: return {16'd0, m_lat_last};
      7: return {16'd0, m_lat_max};
      default: begin
        if (w >= 8 && w < 16) return m_event[w-8];
        if (w >= 16 && w < 32) return m_hist[w-16];
        return '0;
      end
    endcase
  endfunction

  function automatic bit is_mapped(logic [ApbAddrWidth-1:0] addr);
    return (int'(addr) >> 2) < Words;
  endfunction

  function automatic bit is_writable(logic [ApbAddrWidth-1:0] addr);
    int unsigned w;
    w = int'(addr) >> 2;
    return w == 1 || w == 3 || w == 4;
  endfunction

  always @(posedge clk) begin
    bit access;
    bit write_ok;
    bit clearing;
    int unsigned w;
    logic [31:0] merged;
    logic [Events-1:0] inc;

    if (!rst_n) begin
      m_budget = 16'd7000;
      m_weights = 32'h8888_8888;
      m_budget_pending = 1'b0;
      m_weights_pending = 1'b0;
      m_generation = '0;
      m_hist_shift = '0;
      m_lat_last = '0;
      m_lat_max = '0;
      for (int i = 0; i < Events; i++) m_event[i] = '0;
      for (int i = 0; i < HistBins; i++) m_hist[i] = '0;
    end else begin
      access = psel && penable;
      w = int'(paddr) >> 2;
      write_ok = access && pwrite && is_mapped(paddr) && is_writable(paddr);
      clearing = write_ok && w == 1 && pstrb[0] && pwdata[0];

      // apply sees the pending bits before this cycle's write
      if (csr.apply) begin
        if (m_weights_pending) m_generation = m_generation + 1;
        m_weights_pending = 1'b0;
        m_budget_pending  = 1'b0;
      end

      if (write_ok && w == 1 && pstrb[1]) m_hist_shift = pwdata[11:8];
      if (write_ok && w == 3 && pstrb[1:0] != 0) begin
        merged = {16'd0, m_budget};
        for (int b = 0; b < 2; b++) if (pstrb[b]) merged[8*b+:8] = pwdata[8*b+:8];
        m_budget = (merged < 32) ? 16'd32 : merged[15:0];
        m_budget_pending = 1'b1;
      end
      if (write_ok && w == 4 && pstrb != 0) begin
        merged = m_weights;
        for (int b = 0; b < 4; b++) if (pstrb[b]) merged[8*b+:8] = pwdata[8*b+:8];
        m_weights = merged;
        m_weights_pending = 1'b1;
      end

      inc[0] = csr.rec_taken;
      inc[1] = csr.rec_taken && csr.rec_failed && csr.rec_cause == CAUSE_BUDGET;
      inc[2] = csr.rec_taken && csr.rec_failed && csr.rec_cause == CAUSE_DEFECT;
      inc[3] = csr.rec_taken && csr.rec_failed && csr.rec_cause == CAUSE_EDGE;
      inc[4] = csr.rec_taken && csr.rec_failed && csr.rec_cause == CAUSE_PEEL;
      inc[5] = csr.rec_taken && csr.rec_failed && csr.rec_cause == CAUSE_SEQUENCE;
      inc[6] = csr.dropped;
      inc[7] = csr.seq_err;

      if (clearing) begin
        for (int i = 0; i < Events; i++) m_event[i] = '0;
        for (int i = 0; i < HistBins; i++) m_hist[i] = '0;
        m_lat_last = '0;
        m_lat_max  = '0;
      end else begin
        for (int i = 0; i < Events; i++) if (inc[i]) m_event[i] = sat_inc(m_event[i]);
        if (csr.lat_valid) begin
          m_hist[bin_of(csr.lat_value, m_hist_shift)] =
              sat_inc(m_hist[bin_of(csr.lat_value, m_hist_shift)]);
          m_lat_last = csr.lat_value;
          if (csr.lat_value > m_lat_max) m_lat_max = csr.lat_value;
        end
      end
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // one APB transfer; prdata, pready and pslverr are compared just before the access edge
  task automatic apb(input bit write, input logic [ApbAddrWidth-1:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input bit check_data = 1'b1);
    logic [31:0] expected;
    bit error_expected;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= strb;
    pprot <= 3'($urandom_range(7));
    @(negedge clk);
    penable <= 1'b1;
    #(Period / 2 - 1);
    expected = write ? 32'd0 : expected_read(addr);
    error_expected = !is_mapped(addr) || (write && !is_writable(addr));
    check(pready === 1'b1, $sformatf("pready low in the access phase at %h", addr));
    check(pslverr === error_expected, $sformatf("pslverr %b at %h write %b", pslverr, addr, write));
    if (!write && check_data) begin
      check(prdata === expected, $sformatf("read %h: %h, expected %h", addr, prdata, expected));
    end
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic read_all();
    for (int w = 0; w < Words; w++) begin
      apb(1'b0, ApbAddrWidth'(4 * w), '0, '0);
    end
  endtask

  task automatic idle_cycles(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_event(input int unsigned kind);
    csr.rec_taken <= 1'b0;
    csr.dropped   <= 1'b0;
    csr.seq_err   <= 1'b0;
    case (kind)
      6: csr.dropped <= 1'b1;
      7: csr.seq_err <= 1'b1;
      default: begin
        csr.rec_taken  <= 1'b1;
        csr.rec_failed <= kind != 0;
        csr.rec_cause  <= (kind == 0) ? CAUSE_NONE : cause_e'(kind);
      end
    endcase
  endtask

  task automatic events_off();
    csr.rec_taken <= 1'b0;
    csr.dropped <= 1'b0;
    csr.seq_err <= 1'b0;
    csr.lat_valid <= 1'b0;
    csr.apply <= 1'b0;
  endtask

  task automatic latency_sample(input logic [15:0] latency);
    csr.lat_valid <= 1'b1;
    csr.lat_value <= latency;
    @(negedge clk);
    csr.lat_valid <= 1'b0;
    @(negedge clk);
  endtask

  initial begin
    csr.apply = 1'b0;
    csr.win_open = 1'b0;
    csr.win_ready = 1'b0;
    csr.lat_valid = 1'b0;
    csr.lat_value = '0;
    csr.active_weights = 32'h8888_8888;
    csr.resync = 1'b1;
    csr.run_open = 1'b0;
    csr.slots_held = '0;
    csr.dropped = 1'b0;
    csr.seq_err = 1'b0;
    csr.rec_taken = 1'b0;
    csr.rec_failed = 1'b0;
    csr.rec_cause = CAUSE_NONE;
    csr.rec_timed = 1'b0;
    csr.queued = '0;

    // pready stays low in reset; the setup phase is in the last reset cycle
    repeat (3) begin
      @(negedge clk);
      check(pready === 1'b0, "pready high in reset");
    end
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= RegId;
    @(negedge clk);
    rst_n   <= 1'b1;
    penable <= 1'b1;
    #(Period / 2 - 1);
    check(pready === 1'b1 && pslverr === 1'b0 && prdata === IdValue, $sformatf(
          "first access after reset: pready %b prdata %h", pready, prdata));
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    @(negedge clk);

    // reset values
    check(expected_read(RegStatus) == 32'h0000_0001, "model STATUS reset value");
    read_all();

    // read-only and unmapped accesses change nothing
    for (int w = 0; w < Words; w++) begin
      if (!is_writable(ApbAddrWidth'(4 * w))) begin
        apb(1'b1, ApbAddrWidth'(4 * w), 32'hFFFF_FFFF, 4'hF);
      end
    end
    apb(1'b1, 12'h080, 32'h1234_5678, 4'hF);
    apb(1'b0, 12'h080, '0, '0);
    apb(1'b1, 12'hFFC, 32'h1234_5678, 4'hF);
    apb(1'b0, 12'hFFC, '0, '0);
    apb(1'b0, 12'h400, '0, '0);
    read_all();

    // byte strobes and ignored address bits
    apb(1'b1, RegWeights, 32'h1234_5678, 4'b0001);
    apb(1'b0, RegWeights, '0, '0);
    apb(1'b1, RegWeights | 12'h3, 32'hAABB_CCDD, 4'b1010);
    apb(1'b0, RegWeights | 12'h1, '0, '0);
    apb(1'b1, RegWeights, 32'h0000_0000, 4'b0000);
    apb(1'b0, RegWeights, '0, '0);
    apb(1'b1, RegCtrl, 32'h0000_0F00, 4'b0001);
    apb(1'b0, RegCtrl, '0, '0);
    apb(1'b1, RegCtrl, 32'hFFFF_F5FE, 4'b0010);
    apb(1'b0, RegCtrl, '0, '0);
    apb(1'b1, RegBudget, 32'hFFFF_1234, 4'b1100);
    apb(1'b0, RegBudget, '0, '0);

    // budget floor, checked after the strobes
    for (int i = 0; i < 7; i++) begin
      automatic int unsigned values[7] = '{0, 1, 31, 32, 7000, 33, 65535};
      apb(1'b1, RegBudget, values[i], 4'b0011);
      apb(1'b0, RegBudget, '0, '0);
    end
    apb(1'b1, RegBudget, 32'h0000_0100, 4'b0011);
    apb(1'b1, RegBudget, 32'h0000_0010, 4'b0001);
    apb(1'b0, RegBudget, '0, '0);
    apb(1'b1, RegBudget, 32'h0000_0000, 4'b0010);
    apb(1'b0, RegBudget, '0, '0);
    apb(1'b1, RegBudget, 32'h0000_1B58, 4'b0011);
    apb(1'b0, RegBudget, '0, '0);
    apb(1'b0, RegStatus, '0, '0);

    // pending bits and apply
    @(negedge clk);
    csr.apply <= 1'b1;
    @(negedge clk);
    csr.apply <= 1'b0;
    apb(1'b0, RegStatus, '0, '0);
    apb(1'b1, RegWeights, 32'h1111_2222, 4'hF);
    apb(1'b1, RegWeights, 32'h3333_4444, 4'hF);
    apb(1'b0, RegStatus, '0, '0);
    @(negedge clk);
    csr.apply <= 1'b1;
    @(negedge clk);
    csr.apply <= 1'b0;
    apb(1'b0, RegStatus, '0, '0);
    check(csr.generation == m_generation, "generation on the interface");
    check(csr.shadow_weights == 32'h3333_4444, "shadow weights on the interface");

    // a write in the cycle of apply stays pending
    apb(1'b1, RegWeights, 32'h5555_6666, 4'hF);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= RegWeights;
    pwdata <= 32'h7777_8888;
    pstrb <= 4'hF;
    @(negedge clk);
    penable   <= 1'b1;
    csr.apply <= 1'b1;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    csr.apply <= 1'b0;
    apb(1'b0, RegStatus, '0, '0);
    apb(1'b0, RegWeights, '0, '0);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= RegBudget;
    pwdata <= 32'd500;
    pstrb <= 4'hF;
    @(negedge clk);
    penable   <= 1'b1;
    csr.apply <= 1'b1;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    csr.apply <= 1'b0;
    apb(1'b0, RegStatus, '0, '0);
    check(csr.budget_pending && csr.shadow_budget == 16'd500, "budget pending after apply");

    // generation wraps modulo 16
    for (int i = 0; i < 18; i++) begin
      apb(1'b1, RegWeights, $urandom, 4'hF);
      csr.apply <= 1'b1;
      @(negedge clk);
      csr.apply <= 1'b0;
      apb(1'b0, RegStatus, '0, '0);
    end

    // status fields from the units
    for (int i = 0; i < 20; i++) begin
      csr.resync <= 1'($urandom);
      csr.run_open <= 1'($urandom);
      csr.win_open <= 1'($urandom);
      csr.win_ready <= 1'($urandom);
      csr.slots_held <= 2'($urandom_range(3));
      csr.queued <= 2'($urandom_range(2));
      csr.active_weights <= $urandom;
      @(negedge clk);
      apb(1'b0, RegStatus, '0, '0);
      apb(1'b0, RegActiveWeights, '0, '0);
    end

    // counters from events
    for (int i = 0; i < 300; i++) begin
      pulse_event($urandom_range(7));
      @(negedge clk);
      events_off();
      if ($urandom_range(3) == 0) @(negedge clk);
    end
    read_all();

    // a read in the cycle of an increment returns the value before it
    for (int k = 0; k < Events; k++) begin
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= RegCntRecords + ApbAddrWidth'(4 * k);
      @(negedge clk);
      penable <= 1'b1;
      pulse_event(k);
      #(Period / 2 - 1);
      check(prdata === m_event[k], $sformatf("counter %0d read in its increment cycle", k));
      @(negedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
      events_off();
      apb(1'b0, RegCntRecords + ApbAddrWidth'(4 * k), '0, '0);
    end

    // clear in the cycle of an increment loses the increment
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= RegCtrl;
    pwdata <= 32'h0000_0101;
    pstrb <= 4'b0011;
    @(negedge clk);
    penable <= 1'b1;
    pulse_event(2);
    csr.seq_err <= 1'b1;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    events_off();
    read_all();
    for (int k = 0; k < Events; k++) check(m_event[k] == 0, "model counter after clear");

    // saturation, from a preloaded counter value
    for (int k = 0; k < Events; k++) begin
      @(negedge clk);
      case (k)
        0: force u_csr.g_event[0].u_counter.value = 32'hFFFF_FFFD;
        1: force u_csr.g_event[1].u_counter.value = 32'hFFFF_FFFD;
        2: force u_csr.g_event[2].u_counter.value = 32'hFFFF_FFFD;
        3: force u_csr.g_event[3].u_counter.value = 32'hFFFF_FFFD;
        4: force u_csr.g_event[4].u_counter.value = 32'hFFFF_FFFD;
        5: force u_csr.g_event[5].u_counter.value = 32'hFFFF_FFFD;
        6: force u_csr.g_event[6].u_counter.value = 32'hFFFF_FFFD;
        default: force u_csr.g_event[7].u_counter.value = 32'hFFFF_FFFD;
      endcase
      #1;
      case (k)
        0: release u_csr.g_event[0].u_counter.value;
        1: release u_csr.g_event[1].u_counter.value;
        2: release u_csr.g_event[2].u_counter.value;
        3: release u_csr.g_event[3].u_counter.value;
        4: release u_csr.g_event[4].u_counter.value;
        5: release u_csr.g_event[5].u_counter.value;
        6: release u_csr.g_event[6].u_counter.value;
        default: release u_csr.g_event[7].u_counter.value;
      endcase
      m_event[k] = 32'hFFFF_FFFD;
      for (int i = 0; i < 5; i++) begin
        @(negedge clk);
        pulse_event(k);
        @(negedge clk);
        events_off();
        apb(1'b0, RegCntRecords + ApbAddrWidth'(4 * k), '0, '0);
      end
      check(m_event[k] == 32'hFFFF_FFFF, "model counter saturated");
    end
    @(negedge clk);
    force u_csr.g_hist[3].u_counter.value = 32'hFFFF_FFFE;
    #1;
    release u_csr.g_hist[3].u_counter.value;
    m_hist[3] = 32'hFFFF_FFFE;
    for (int i = 0; i < 3; i++) begin
      latency_sample(16'd3);
      apb(1'b0, RegHist + 12'd12, '0, '0);
    end

    // histogram with several shifts
    for (int s = 0; s < 5; s++) begin
      automatic int unsigned shifts[5] = '{0, 1, 3, 8, 15};
      apb(1'b1, RegCtrl, 32'h0000_0001 | (32'(shifts[s]) << 8), 4'b0011);
      for (int i = 0; i < 60; i++) begin
        logic [15:0] latency;
        case ($urandom_range(
            3
        ))
          0: latency = 16'($urandom_range(20));
          1: latency = 16'($urandom_range(400));
          2: latency = 16'hFFFF;
          default: latency = 16'($urandom);
        endcase
        latency_sample(latency);
      end
      read_all();
    end

    // a clear write with the strobe off leaves the counters alone
    apb(1'b1, RegCtrl, 32'h0000_0001, 4'b0010);
    read_all();

    idle_cycles(4);
    $display("tb_csr: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("%0d passed, 0 failed", checks);
    end else begin
      $display("%0d passed, %0d failed", checks - errors, errors);
      $error("tb_csr failed");
    end
    $finish;
  end

endmodule
