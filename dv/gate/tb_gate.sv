`timescale 1ns / 1ps

module tb_gate;

  localparam time Period = 2;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned MaxCycles = 200_000;
  localparam int unsigned RunRounds = 40;
  localparam logic [31:0] IdValue = 32'h5355_4644;

  typedef struct {
    int unsigned round;
    logic [83:0] checks;
    bit persistent;
  } error_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [127:0] s_axis_tdata = '0;

  logic m_axis_tvalid;
  logic m_axis_tready = 1'b0;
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

  bit out_of_reset = 1'b0;
  int unsigned errors = 0;
  int unsigned received = 0;
  logic [255:0] expected[$];

  sar_ufd dut (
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
      .pslverr(pslverr)
  );

  always #(Period / 2) clk = ~clk;

  function automatic logic [255:0] record(input logic [168:0] flips, input int unsigned first_round,
                                          input int unsigned rounds, input bit final_window);
    logic [255:0] word = '0;
    word[168:0] = flips;
    for (int r = 0; r < 13; r++) word[169] ^= flips[13*r];
    word[174] = final_window;
    word[175] = final_window;
    word[211:180] = first_round;
    word[216:212] = rounds[4:0];
    return word;
  endfunction

  // records of a run of RunRounds rounds with the final flag on the last
  task automatic expect_run(input logic [168:0] window0_flips);
    expected.push_back(record(window0_flips, 0, 13, 1'b0));
    expected.push_back(record('0, 13, 13, 1'b0));
    expected.push_back(record('0, 26, RunRounds - 26, 1'b1));
  endtask

  task automatic send_beat(input logic [83:0] measurements, input int unsigned index,
                           input bit final_round);
    s_axis_tdata <= {index[31:0], 11'd0, final_round, measurements};
    s_axis_tvalid <= 1'b1;
    do @(posedge clk); while (s_axis_tready !== 1'b1);
    s_axis_tvalid <= 1'b0;
  endtask

  task automatic send_run(input error_t error);
    logic [83:0] measurements;
    for (int unsigned r = 0; r < RunRounds; r++) begin
      measurements = '0;
      if (error.persistent ? r >= error.round : r == error.round) measurements = error.checks;
      send_beat(measurements, r, r == RunRounds - 1);
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    psel <= 1'b1;
    paddr <= address;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    data = prdata;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // control outputs known from the first cycle after reset
  always @(negedge clk) begin
    if (out_of_reset && $isunknown(
            {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr}
        )) begin
      $error("control output unknown: tready %b tvalid %b tlast %b pready %b pslverr %b",
             s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr);
      errors++;
    end
  end

  // record checks
  always @(posedge clk) begin
    if (out_of_reset && m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      if (expected.size() == 0) begin
        $error("record %0d not expected: %h", received, m_axis_tdata);
        errors++;
      end else begin
        if (m_axis_tdata !== expected[0] || m_axis_tlast !== expected[0][175]) begin
          $error("record %0d: got %h tlast %b, expected %h", received, m_axis_tdata,
                 m_axis_tlast, expected[0]);
          errors++;
        end
        void'(expected.pop_front());
      end
      received++;
    end
  end

  initial begin
    int unsigned total;
    logic [31:0] id;
    logic [168:0] flips;

    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    m_axis_tready <= 1'b1;
    @(posedge clk);
    out_of_reset = 1'b1;
    if (s_axis_tready !== 1'b1 || pready !== 1'b1) begin
      $error("tready %b and pready %b after reset, expected 1", s_axis_tready, pready);
      errors++;
    end

    apb_read(12'h000, id);
    if (id !== IdValue || pslverr !== 1'b0) begin
      $error("ID read %h pslverr %b, expected %h", id, pslverr, IdValue);
      errors++;
    end

    // all-zero run
    expect_run('0);
    send_run('{round: 0, checks: '0, persistent: 1'b0});

    // measurement error on check (5, 2) in round 3, matched by its timelike edge
    expect_run('0);
    send_run('{round: 3, checks: 84'd1 << 32, persistent: 1'b0});

    // error on qubit (5, 6) from round 5, seen by checks (5, 2) and (6, 3)
    flips = '0;
    flips[71] = 1'b1;
    expect_run(flips);
    send_run('{round: 5, checks: (84'd1 << 32) | (84'd1 << 39), persistent: 1'b1});

    // Error on boundary qubit (4, 0) from round 5, seen by check (4, 0) alone. The first grown
    // boundary edge of that check in incident-edge order is qubit (3, 0), which the peel emits.
    flips = '0;
    flips[39] = 1'b1;
    expect_run(flips);
    send_run('{round: 5, checks: 84'd1 << 24, persistent: 1'b1});

    total = 12;
    fork
      begin
        wait (received == total);
      end
      begin
        repeat (MaxCycles) @(posedge clk);
        $error("%0d of %0d records after %0d cycles", received, total, MaxCycles);
        errors++;
      end
    join_any
    disable fork;
    repeat (10) @(posedge clk);

    if (expected.size() != 0) begin
      $error("%0d records missing", expected.size());
      errors++;
    end
    if (errors == 0) $display("PASS tb_gate: %0d records", received);
    else $display("FAIL tb_gate: %0d errors", errors);
    $finish;
  end

endmodule
