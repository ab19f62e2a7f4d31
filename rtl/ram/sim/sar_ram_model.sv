module sar_ram_model #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  // start state, random under +sar_ram_random
  initial begin
    logic [WIDTH-1:0] word;
    bit random_fill;

    random_fill = $test$plusargs("sar_ram_random");
    for (int unsigned i = 0; i < DEPTH; i++) begin
      word = '0;
      for (int unsigned b = 0; b < WIDTH; b++) begin
        word[b] = random_fill && $urandom_range(1) != 0;
      end
      mem[i] = word;
    end
  end

  // The output is unknown after a write or an idle cycle, so that a user relying on the macro to
  // hold its read data fails in simulation.
  always @(posedge clk) begin
    if (ce === 1'b1 && we === 1'b1) begin
      mem[addr] <= wdata;
      rdata <= 'x;
    end else if (ce === 1'b1 && we === 1'b0) begin
      rdata <= mem[addr];
    end else begin
      rdata <= 'x;
    end
  end
endmodule
