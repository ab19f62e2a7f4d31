module tb_ram;

  // flops, one macro, macro rows with a macro tail, a flop tail, and a tail alone
  localparam int unsigned Sizes = 7;
  localparam int unsigned Width[Sizes] = '{12, 32, 32, 16, 40, 32, 39};
  localparam int unsigned Depth[Sizes] = '{200, 256, 547, 2200, 546, 260, 110};

  localparam int unsigned RandomSteps = 4000;
  localparam int unsigned MaxCycles = 100_000;
  localparam int unsigned ReportedErrors = 10;

  logic clk;
  int unsigned errors[Sizes];
  int unsigned finished = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar i = 0; i < Sizes; i++) begin : g_size
    localparam int unsigned W = Width[i];
    localparam int unsigned D = Depth[i];
    localparam int unsigned AddrWidth = (D > 1) ? $clog2(D) : 1;

    logic [W-1:0] model[D];
    logic [W-1:0] expected;
    bit expected_valid = 1'b0;
    int unsigned last_addr = 0;

    logic req;
    logic we;
    logic [AddrWidth-1:0] addr;
    logic [W-1:0] wdata;
    logic [W-1:0] rdata;

    sar_ram_if #(
        .WIDTH(W),
        .DEPTH(D)
    ) ram ();

    sar_ram_sp #(
        .WIDTH(W),
        .DEPTH(D)
    ) u_ram (
        .clk (clk),
        .port(ram.mem)
    );

    assign ram.req = req;
    assign ram.we = we;
    assign ram.addr = addr;
    assign ram.wdata = wdata;
    assign rdata = ram.rdata;

    function automatic logic [W-1:0] random_word();
      return W'({$urandom, $urandom});
    endfunction

    // drive at the falling edge, update the model behind the rising edge, check at the next fall
    task automatic step(input bit next_req, input bit next_we, input int unsigned next_addr,
                        input logic [W-1:0] next_wdata);
      req = next_req;
      we = next_we;
      addr = AddrWidth'(next_addr);
      wdata = next_wdata;
      @(posedge clk);
      if (next_req && next_we) begin
        model[next_addr] = next_wdata;
      end
      if (next_req && !next_we) begin
        expected = model[next_addr];
        expected_valid = 1'b1;
        last_addr = next_addr;
      end
      @(negedge clk);
      if (expected_valid && rdata !== expected) begin
        errors[i]++;
        if (errors[i] <= ReportedErrors) begin
          $error("%0d x %0d: rdata %h, expected %h from address %0d", D, W, rdata, expected,
                 last_addr);
        end
      end
    endtask

    initial begin
      int unsigned next_addr;

      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      @(negedge clk);

      // fill
      for (int unsigned a = 0; a < D; a++) begin
        step(1'b1, 1'b1, a, random_word());
      end

      // mixed traffic, often on the address read last
      for (int unsigned n = 0; n < RandomSteps; n++) begin
        next_addr = ($urandom_range(3) == 0) ? last_addr : $urandom_range(D - 1);
        step($urandom_range(3) != 0, $urandom_range(1) != 0, next_addr, random_word());
      end

      // read back
      for (int unsigned a = 0; a < D; a++) begin
        step(1'b1, 1'b0, a, random_word());
        if ($urandom_range(3) == 0) begin
          step(1'b0, 1'b0, 0, random_word());
        end
      end

      step(1'b0, 1'b0, 0, '0);
      finished++;
    end
  end

  initial begin
    int unsigned total;

    fork
      wait (finished == Sizes);
      repeat (MaxCycles) @(posedge clk);
    join_any
    if (finished != Sizes) begin
      $fatal(1, "time-out after %0d cycles", MaxCycles);
    end

    total = 0;
    for (int unsigned i = 0; i < Sizes; i++) begin
      total += errors[i];
    end
    if (total != 0) begin
      $error("%0d mismatches", total);
    end else begin
      $display("tb_ram: %0d sizes passed", Sizes);
    end
    $finish;
  end
endmodule
