module sar_ram_tiled
  import sar_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 547,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 req,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  // tiling
  localparam plan_t Plan = best_plan(WIDTH, DEPTH);
  localparam int unsigned MainKind = int'(Plan.main_kind);
  localparam int unsigned TailKind = int'(Plan.tail_kind);

  localparam int unsigned MainDepth = kind_depth(MainKind);
  localparam int unsigned MainWidth = kind_width(MainKind);
  localparam int unsigned MainAddrWidth = $clog2(MainDepth);
  localparam int unsigned MainRows = DEPTH / MainDepth;
  localparam int unsigned MainColumns = kind_columns(WIDTH, MainKind);

  localparam int unsigned TailBase = MainRows * MainDepth;
  localparam int unsigned TailEntries = DEPTH - TailBase;
  localparam bit TailMacros = TailKind < MacroKinds;
  localparam bit TailFlopArray = TailKind == TailFlops;
  localparam int unsigned TailDepth = TailMacros ? kind_depth(TailKind) : TailEntries;
  localparam int unsigned TailWidth = kind_width(TailKind);
  localparam int unsigned TailAddrWidth = (TailDepth > 1) ? $clog2(TailDepth) : 1;
  localparam int unsigned TailRows = TailMacros ? (TailEntries + TailDepth - 1) / TailDepth :
      TailFlopArray ? 1 : 0;
  localparam int unsigned TailColumns = kind_columns(WIDTH, TailKind);

  localparam int unsigned Rows = MainRows + TailRows;
  localparam int unsigned OffsetWidth = (AddrWidth > TailAddrWidth) ? AddrWidth : TailAddrWidth;

  logic [ Rows-1:0] row_hit;
  logic [WIDTH-1:0] row_rdata   [Rows];

  // read select and held data
  logic [ Rows-1:0] read_hit_q;
  logic [WIDTH-1:0] read_data;
  logic [WIDTH-1:0] held_data_q;

  // main rows
  for (genvar r = 0; r < MainRows; r++) begin : g_main
    logic [MainColumns*MainWidth-1:0] wide_wdata;
    logic [MainColumns*MainWidth-1:0] wide_rdata;

    assign row_hit[r] = (32'(addr) >> MainAddrWidth) == r;
    always_comb begin
      wide_wdata = '0;
      wide_wdata[WIDTH-1:0] = wdata;
    end

    for (genvar c = 0; c < MainColumns; c++) begin : g_column
      sar_ram_macro #(
          .WIDTH(MainWidth),
          .DEPTH(MainDepth)
      ) u_macro (
          .clk  (clk),
          .ce   (req && row_hit[r]),
          .we   (we),
          .addr (addr[MainAddrWidth-1:0]),
          .wdata(wide_wdata[c*MainWidth+:MainWidth]),
          .rdata(wide_rdata[c*MainWidth+:MainWidth])
      );
    end

    assign row_rdata[r] = wide_rdata[WIDTH-1:0];
  end

  // tail, addressed from the end of the main rows
  if (TailRows > 0) begin : g_tail
    logic                   below_tail;
    logic [OffsetWidth-1:0] offset;

    assign {below_tail, offset} = (OffsetWidth + 1)'(addr) - (OffsetWidth + 1)'(TailBase);

    if (TailMacros) begin : g_macros
      for (genvar t = 0; t < TailRows; t++) begin : g_row
        logic [TailColumns*TailWidth-1:0] wide_wdata;
        logic [TailColumns*TailWidth-1:0] wide_rdata;

        assign row_hit[MainRows+t] = !below_tail && (32'(offset) >> TailAddrWidth) == t;
        always_comb begin
          wide_wdata = '0;
          wide_wdata[WIDTH-1:0] = wdata;
        end

        for (genvar c = 0; c < TailColumns; c++) begin : g_column
          sar_ram_macro #(
              .WIDTH(TailWidth),
              .DEPTH(TailDepth)
          ) u_macro (
              .clk  (clk),
              .ce   (req && row_hit[MainRows+t]),
              .we   (we),
              .addr (offset[TailAddrWidth-1:0]),
              .wdata(wide_wdata[c*TailWidth+:TailWidth]),
              .rdata(wide_rdata[c*TailWidth+:TailWidth])
          );
        end

        assign row_rdata[MainRows+t] = wide_rdata[WIDTH-1:0];
      end
    end else begin : g_flops
      assign row_hit[MainRows] = !below_tail && (32'(offset) >> TailAddrWidth) == 0;

      sar_ram_flop #(
          .WIDTH(WIDTH),
          .DEPTH(TailEntries)
      ) u_flops (
          .clk  (clk),
          .req  (req && row_hit[MainRows]),
          .we   (we),
          .addr (offset[TailAddrWidth-1:0]),
          .wdata(wdata),
          .rdata(row_rdata[MainRows])
      );
    end
  end

  // The select loads every cycle and so needs no reset. It is known one cycle after req is.
  always_ff @(posedge clk) begin
    read_hit_q <= (req && !we) ? row_hit : '0;
  end

  always_comb begin
    read_data = '0;
    for (int r = 0; r < Rows; r++) begin
      if (read_hit_q[r]) begin
        read_data = read_data | row_rdata[r];
      end
    end
  end

  // macros do not hold their output, so the last read is kept here
  always_ff @(posedge clk) begin
    if (|read_hit_q) begin
      held_data_q <= read_data;
    end
  end

  assign rdata = (|read_hit_q) ? read_data : held_data_q;
endmodule
