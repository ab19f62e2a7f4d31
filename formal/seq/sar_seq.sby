[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top sar_seq_formal -f sar_seq_formal.f
prep -top sar_seq_formal

[file sar_seq_formal.f]
sar_pkg.sv
sar_ctrl_if.sv
sar_win_if.sv
sar_csr_if.sv
sar_seq.sv
sar_seq_formal.sv

[files]
rtl/sar_pkg.sv
rtl/sar_ctrl_if.sv
rtl/sar_win_if.sv
rtl/sar_csr_if.sv
rtl/sar_seq.sv
formal/seq/sar_seq_formal.sv
