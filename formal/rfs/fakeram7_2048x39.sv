// empty in the proofs, so the read data is free in every cycle and stands for any program
module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [38:0] wd_in,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic        clk
);
endmodule
