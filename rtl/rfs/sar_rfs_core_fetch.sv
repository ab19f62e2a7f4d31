module sar_rfs_core_fetch
  import sar_rfs_pkg::*;
  import sar_rfs_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sar_rfs_win_if.mem program_win,

    input logic                        stopped,
    input logic                        running,
    input logic                        start,
    input logic [ProgramAddrWidth-1:0] entry,
    input logic                        pop,
    input logic                        redirect,
    input logic [ProgramAddrWidth-1:0] target,
    input logic                        cancel,

    output logic   head_valid,
    output instr_t head
);

  localparam int unsigned HalfWidth = InstrWidth / 2;
  localparam pc_t PastEnd = pc_t'(ProgramDepth);

  sar_ram_if #(
      .WIDTH(HalfWidth),
      .DEPTH(ProgramDepth)
  ) low_ram ();

  sar_ram_if #(
      .WIDTH(HalfWidth),
      .DEPTH(ProgramDepth)
  ) high_ram ();

  pc_t fetch_pc_q;
  logic inflight_q;
  logic inflight_past_q;
  logic window_high_q;
  logic [QueueCountWidth-1:0] count_q;
  instr_t entry_q[QueueDepth];

  logic credit;
  logic fetch;
  logic fetch_ram;
  logic start_fetch;
  logic window;
  logic [ProgramAddrWidth-1:0] window_addr;
  logic [ProgramAddrWidth-1:0] ram_addr;
  instr_t incoming;
  logic [QueueCountWidth-1:0] kept;

  // fetch runs ahead while the queue and the read in flight leave room
  assign credit = 32'(count_q) + 32'(inflight_q) < QueueDepth;
  assign fetch = running && credit && fetch_pc_q <= PastEnd;
  assign fetch_ram = fetch && fetch_pc_q < PastEnd;

  // A trig_in start that meets a window access leaves the port to the window, and the entry is
  // fetched in the next cycle instead.
  assign start_fetch = start && !program_win.req;
  assign window = stopped && !start_fetch;
  assign window_addr = ProgramAddrWidth'(program_win.addr >> 1);
  assign ram_addr = start_fetch ? entry : window ? window_addr : fetch_pc_q[ProgramAddrWidth-1:0];

  assign low_ram.req = start_fetch || fetch_ram ||
      (window && program_win.req && !program_win.addr[0]);
  assign high_ram.req = start_fetch || fetch_ram ||
      (window && program_win.req && program_win.addr[0]);
  assign low_ram.we = window && program_win.we;
  assign high_ram.we = window && program_win.we;
  assign low_ram.addr = ram_addr;
  assign high_ram.addr = ram_addr;
  assign low_ram.wdata = program_win.wdata;
  assign high_ram.wdata = program_win.wdata;

  sar_ram_sp #(
      .WIDTH(HalfWidth),
      .DEPTH(ProgramDepth)
  ) u_low_ram (
      .clk (clk),
      .port(low_ram.mem)
  );

  sar_ram_sp #(
      .WIDTH(HalfWidth),
      .DEPTH(ProgramDepth)
  ) u_high_ram (
      .clk (clk),
      .port(high_ram.mem)
  );

  always_ff @(posedge clk) begin
    if (window && program_win.req) begin
      window_high_q <= program_win.addr[0];
    end
  end

  assign program_win.rdata = window_high_q ? high_ram.rdata : low_ram.rdata;

  // fetch address and the read in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_pc_q <= '0;
      inflight_q <= 1'b0;
      inflight_past_q <= 1'b0;
    end else if (start) begin
      fetch_pc_q <= pc_t'(entry) + pc_t'(start_fetch);
      inflight_q <= start_fetch;
      inflight_past_q <= 1'b0;
    end else if (redirect) begin
      fetch_pc_q <= pc_t'(target);
      inflight_q <= 1'b0;
      inflight_past_q <= 1'b0;
    end else begin
      if (fetch) begin
        fetch_pc_q <= fetch_pc_q + 1'b1;
      end
      inflight_q <= fetch && !cancel;
      inflight_past_q <= !fetch_ram;
    end
  end

  // The cycle after 4,095 gets a marker in place of an instruction, which halts with cause
  // address when it reaches issue.
  assign incoming = predecode(
      inflight_past_q ? '0 : {high_ram.rdata, low_ram.rdata}, inflight_past_q
  );

  // shifting queue, the head is entry 0
  assign kept = count_q - QueueCountWidth'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n || start || redirect || cancel) begin
      count_q <= '0;
    end else begin
      count_q <= kept + QueueCountWidth'(inflight_q);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (inflight_q && 32'(kept) == i) begin
        entry_q[i] <= incoming;
      end else if (pop && i + 1 < QueueDepth) begin
        entry_q[i] <= entry_q[(i+1)%QueueDepth];
      end
    end
  end

  assign head_valid = count_q != '0;
  assign head = entry_q[0];

endmodule
