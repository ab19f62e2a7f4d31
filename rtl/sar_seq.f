rtl/sar_pkg.sv
rtl/sar_ctrl_if.sv
rtl/sar_win_if.sv
rtl/sar_csr_if.sv
rtl/sar_seq.sv
