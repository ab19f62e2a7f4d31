module sar_rfs_csr
  import sar_rfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    output logic [            31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq,

    sar_rfs_ctl_if.csr ctl,
    sar_rfs_win_if.csr program_win,
    sar_rfs_tab_if.csr table_win,
    sar_rfs_grp_if.csr groups,
    sar_rfs_frm_if.csr frame,
    sar_rfs_cnt_if.csr counters
);

  localparam int unsigned WordWidth = ApbAddrWidth - 2;
  localparam int unsigned StepWidth = MissingWidth;
  localparam int unsigned FrameWordWidth = $clog2(FrameWords);
  localparam int unsigned FrameWidth = 32 * (2 ** FrameWordWidth);
  localparam int unsigned CounterIndexWidth = $clog2(Counters);
  localparam int unsigned TableWords = 2 * Qubits;
  localparam int unsigned TableAddrWidth = QubitWidth + 1;
  localparam int unsigned ProgramAddrBits = ProgramAddrWidth + 1;
  localparam int unsigned GroupWordWidth = 4;

  typedef logic [WordWidth-1:0] word_t;

  localparam word_t WordId = word_t'(RegId >> 2);
  localparam word_t WordCtrl = word_t'(RegCtrl >> 2);
  localparam word_t WordStatus = word_t'(RegStatus >> 2);
  localparam word_t WordEntry = word_t'(RegEntry >> 2);
  localparam word_t WordTimeout = word_t'(RegTimeout >> 2);
  localparam word_t WordIrqEnable = word_t'(RegIrqEnable >> 2);
  localparam word_t WordIrqStatus = word_t'(RegIrqStatus >> 2);
  localparam word_t WordHaltTimeLo = word_t'(RegHaltTimeLo >> 2);
  localparam word_t WordHaltTimeHi = word_t'(RegHaltTimeHi >> 2);
  localparam word_t WordSentX = word_t'(RegSentX >> 2);
  localparam word_t WordCoveredX = word_t'(RegCoveredX >> 2);
  localparam word_t WordSentZ = word_t'(RegSentZ >> 2);
  localparam word_t WordCoveredZ = word_t'(RegCoveredZ >> 2);
  localparam word_t WordCounters = word_t'(RegCounters >> 2);
  localparam word_t WordFrameX = word_t'(RegFrameX >> 2);
  localparam word_t WordFrameZ = word_t'(RegFrameZ >> 2);
  localparam word_t WordGroup = word_t'(RegGroup >> 2);
  localparam word_t WordTable = word_t'(RegTable >> 2);
  localparam word_t WordProgram = word_t'(RegProgram >> 2);

  // setup-phase decode
  logic setup;
  word_t word;
  logic is_register;
  logic is_writable;
  logic is_group;
  logic is_table;
  logic is_program;
  logic ctrl_start;
  logic ctrl_stop;

  word_t word_q;
  logic write_q;
  logic static_error_q;
  logic window_read_q;
  logic group_q;
  logic table_q;
  logic program_q;
  logic write_ctrl_q;
  logic write_entry_q;
  logic write_timeout_q;
  logic write_irq_enable_q;
  logic write_irq_status_q;
  logic start_q;
  logic stop_q;
  logic clear_errors_q;
  logic frame_clear_q;
  logic counter_clear_q;

  // access phase
  logic access;
  logic first;
  logic stopped;
  logic state_error;
  logic error;
  logic wait_q;
  logic read_error_q;
  logic write_ok;
  logic read_request;
  logic counter_clear;

  // registers
  logic arm_q;
  logic readout_en_q;
  logic [ProgramAddrWidth-1:0] entry_q;
  logic [TimeoutWidth-1:0] timeout_q;
  logic [ProgramAddrWidth-1:0] entry_merged;
  logic [TimeoutWidth-1:0] timeout_merged;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;
  logic irq_q;

  logic [StepWidth-1:0] step[Counters];
  logic [StepWidth-1:0] step_q[Counters];
  logic [CounterWidth-1:0] count[Counters];
  logic [CounterWidth-1:0] counter_words[2**CounterIndexWidth];

  logic [31:0] status;
  logic [FrameWidth-1:0] x_frame_words;
  logic [FrameWidth-1:0] z_frame_words;
  logic [31:0] read_value;

  // apb
  assign setup = psel && !penable;
  assign word = paddr[ApbAddrWidth-1:2];

  assign is_program = word >= WordProgram;
  assign is_table = word >= WordTable && word < WordTable + word_t'(TableWords);
  assign is_group = word >= WordGroup && word < WordGroup + word_t'(Groups * GroupStride / 4) &&
      word[GroupWordWidth-1:0] < GroupWordWidth'(GroupWords);

  always_comb begin
    is_writable = 1'b0;
    is_register = 1'b1;
    unique case (word)
      WordCtrl, WordEntry, WordTimeout, WordIrqEnable, WordIrqStatus: is_writable = 1'b1;
      WordId, WordStatus, WordHaltTimeLo, WordHaltTimeHi: ;
      WordSentX, WordCoveredX, WordSentZ, WordCoveredZ: ;
      default: begin
        is_register = (word >= WordCounters && word < WordCounters + word_t'(Counters)) ||
            (word >= WordFrameX && word < WordFrameX + word_t'(FrameWords)) ||
            (word >= WordFrameZ && word < WordFrameZ + word_t'(FrameWords));
      end
    endcase
  end

  assign ctrl_start = pstrb[0] && pwdata[CtrlStart];
  assign ctrl_stop  = pstrb[0] && pwdata[CtrlStop];

  // The access phase uses the decode of its setup phase, which APB holds stable. These registers
  // load in reset too, because an access in the first cycle after reset has its setup phase in
  // the last reset cycle.
  always_ff @(posedge clk) begin
    if (setup) begin
      word_q <= word;
      write_q <= pwrite;
      static_error_q <= !(is_register || is_group || is_table || is_program) ||
          (pwrite && is_register && !is_writable) ||
          (pwrite && (is_group || is_table || is_program) && pstrb != '1) ||
          (pwrite && word == WordCtrl && ctrl_start && ctrl_stop);
      window_read_q <= !pwrite && (is_table || is_program);
      group_q <= is_group;
      table_q <= is_table;
      program_q <= is_program;
      write_ctrl_q <= pwrite && word == WordCtrl;
      write_entry_q <= pwrite && word == WordEntry;
      write_timeout_q <= pwrite && word == WordTimeout;
      write_irq_enable_q <= pwrite && word == WordIrqEnable;
      write_irq_status_q <= pwrite && word == WordIrqStatus;
      start_q <= ctrl_start;
      stop_q <= ctrl_stop;
      clear_errors_q <= pstrb[0] && pwdata[CtrlClearErrors];
      frame_clear_q <= pstrb[0] && pwdata[CtrlFrameClear];
      counter_clear_q <= pstrb[0] && pwdata[CtrlCounterClear];
    end
  end

  // A window read requests its RAM in the first access cycle and completes in the second. The
  // state that opens a window is taken in the first access cycle, as for a write.
  assign access = psel && penable && rst_n;
  assign first = !wait_q;
  assign stopped = ctl.state == StateStopped;
  assign state_error = ((program_q || group_q) && !stopped) || (table_q && readout_en_q) ||
      (write_ctrl_q && start_q && !stopped);
  assign error = window_read_q ? read_error_q : static_error_q || state_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
      read_error_q <= 1'b0;
    end else begin
      wait_q <= access && window_read_q && first;
      if (access && first) begin
        read_error_q <= state_error;
      end
    end
  end

  assign pready = access && (!window_read_q || wait_q);
  assign pslverr = pready && error;

  assign write_ok = access && write_q && !static_error_q && !state_error;
  assign read_request = access && window_read_q && first && !state_error;

  // windows
  assign program_win.req = (write_ok || read_request) && program_q;
  assign program_win.we = write_q;
  assign program_win.addr = word_q[ProgramAddrBits-1:0];
  assign program_win.wdata = pwdata;

  assign table_win.req = (write_ok || read_request) && table_q;
  assign table_win.we = write_q;
  assign table_win.addr = word_q[TableAddrWidth-1:0];
  assign table_win.wdata = pwdata;
  assign table_win.readout_en = readout_en_q;

  assign groups.we = write_ok && group_q;
  assign groups.group = word_q[GroupWordWidth+:GroupWidth];
  assign groups.word = word_q[GroupWordWidth-1:0];
  assign groups.wdata = pwdata;

  // control
  assign ctl.start = write_ok && write_ctrl_q && start_q;
  assign ctl.stop = write_ok && write_ctrl_q && stop_q && !stopped;
  assign ctl.clear_errors = write_ok && write_ctrl_q && clear_errors_q;
  assign frame.clear_apb = write_ok && write_ctrl_q && frame_clear_q;
  assign counter_clear = write_ok && write_ctrl_q && counter_clear_q;

  // byte strobes
  always_comb begin
    entry_merged   = entry_q;
    timeout_merged = timeout_q;
    for (int unsigned b = 0; b < 4; b++) begin
      if (pstrb[b]) begin
        timeout_merged[8*b+:8] = pwdata[8*b+:8];
      end
    end
    for (int unsigned i = 0; i < ProgramAddrWidth; i++) begin
      if (pstrb[i/8]) begin
        entry_merged[i] = pwdata[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
      readout_en_q <= 1'b0;
      entry_q <= '0;
      timeout_q <= '0;
      irq_enable_q <= '0;
    end else if (write_ok) begin
      if (write_ctrl_q && pstrb[0]) begin
        arm_q <= pwdata[CtrlArm];
        readout_en_q <= pwdata[CtrlReadoutEn];
      end
      if (write_entry_q) begin
        entry_q <= entry_merged;
      end
      if (write_timeout_q) begin
        timeout_q <= timeout_merged;
      end
      if (write_irq_enable_q && pstrb[0]) begin
        irq_enable_q <= pwdata[IrqBits-1:0];
      end
    end
  end

  assign ctl.arm = arm_q;
  assign ctl.entry = entry_q;
  assign ctl.timeout = timeout_q;

  // sticky status, a set wins over a clear in the same cycle
  always_comb begin
    irq_set = '0;
    irq_set[IrqDone] = counters.done;
    irq_set[IrqError] = counters.error;
    irq_set[IrqOverrun] = counters.overrun != '0;
    irq_set[IrqInvalid] = counters.invalid_set;
    irq_set[IrqDrop] = counters.iq_drop;
    irq_set[IrqMissing] = counters.missing != '0;
    irq_set[IrqDuplicate] = counters.duplicate;
    irq_set[IrqFailed] = counters.failed != '0;
  end

  always_comb begin
    irq_clear = '0;
    if (write_ok && write_irq_status_q && pstrb[0]) begin
      irq_clear = pwdata[IrqBits-1:0];
    end
    if (ctl.clear_errors) begin
      irq_clear = '1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  assign irq = irq_q;

  // counters
  always_comb begin
    for (int unsigned i = 0; i < Counters; i++) begin
      step[i] = '0;
    end
    step[CntEvents] = StepWidth'(counters.events);
    step[CntLate] = StepWidth'(counters.late);
    step[CntIq] = StepWidth'(counters.iq);
    step[CntIqDrop] = StepWidth'(counters.iq_drop);
    step[CntDuplicate] = StepWidth'(counters.duplicate);
    step[CntMissing] = counters.missing;
    step[CntRoundsX] = StepWidth'(counters.rounds[TypeX]);
    step[CntRoundsZ] = StepWidth'(counters.rounds[TypeZ]);
    step[CntOverrun] = StepWidth'(counters.overrun[TypeX]) + StepWidth'(counters.overrun[TypeZ]);
    step[CntRecordsX] = StepWidth'(counters.records[TypeX]);
    step[CntRecordsZ] = StepWidth'(counters.records[TypeZ]);
    step[CntFailed] = StepWidth'(counters.failed[TypeX]) + StepWidth'(counters.failed[TypeZ]);
  end

  // The increments come late in their cycle from every unit, one of them straight from an input
  // port, so they are registered before they reach the counters.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < Counters; i++) begin
        step_q[i] <= '0;
      end
    end else begin
      step_q <= step;
    end
  end

  for (genvar i = 0; i < Counters; i++) begin : g_counter
    sar_rfs_csr_counter #(
        .WIDTH(CounterWidth),
        .STEP_WIDTH(StepWidth)
    ) u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(counter_clear),
        .step (step_q[i]),
        .value(count[i])
    );
  end

  // read
  always_comb begin
    status = '0;
    status[1:0] = ctl.state;
    status[6:4] = ctl.cause;
    status[8] = frame.current;
    status[9] = frame.invalid;
    status[16+:PcWidth] = ctl.pc;
  end

  // padded to whole powers of two, so that every index reads a defined word
  always_comb begin
    for (int unsigned i = 0; i < 2 ** CounterIndexWidth; i++) begin
      counter_words[i] = (i < Counters) ? count[i] : '0;
    end
  end

  assign x_frame_words = FrameWidth'(frame.x_frame);
  assign z_frame_words = FrameWidth'(frame.z_frame);

  always_comb begin
    read_value = '0;
    if (program_q) begin
      read_value = program_win.rdata;
    end else if (table_q) begin
      read_value = table_win.rdata;
    end else if (group_q) begin
      read_value = groups.rdata;
    end else if (word_q >= WordCounters && word_q < WordCounters + word_t'(Counters)) begin
      read_value = counter_words[CounterIndexWidth'(word_q-WordCounters)];
    end else if (word_q >= WordFrameX && word_q < WordFrameX + word_t'(FrameWords)) begin
      read_value = x_frame_words[32*FrameWordWidth'(word_q-WordFrameX)+:32];
    end else if (word_q >= WordFrameZ && word_q < WordFrameZ + word_t'(FrameWords)) begin
      read_value = z_frame_words[32*FrameWordWidth'(word_q-WordFrameZ)+:32];
    end else begin
      unique case (word_q)
        WordId: read_value = IdValue;
        WordCtrl: begin
          read_value[CtrlArm] = arm_q;
          read_value[CtrlReadoutEn] = readout_en_q;
        end
        WordStatus: read_value = status;
        WordEntry: read_value[ProgramAddrWidth-1:0] = entry_q;
        WordTimeout: read_value = timeout_q;
        WordIrqEnable: read_value[IrqBits-1:0] = irq_enable_q;
        WordIrqStatus: read_value[IrqBits-1:0] = irq_status_q;
        WordHaltTimeLo: read_value = ctl.halt_time[31:0];
        WordHaltTimeHi: read_value[TimerWidth-33:0] = ctl.halt_time[TimerWidth-1:32];
        WordSentX: read_value = frame.sent_x;
        WordCoveredX: read_value = frame.covered_x;
        WordSentZ: read_value = frame.sent_z;
        WordCoveredZ: read_value = frame.covered_z;
        default: read_value = '0;
      endcase
    end
  end

  assign prdata = (pready && !write_q && !error) ? read_value : '0;

  // byte lanes within a word are ignored
  logic unused;
  assign unused = ^paddr[1:0];

endmodule
