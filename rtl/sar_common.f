rtl/sar_pkg.sv
rtl/sar_ctrl_if.sv
rtl/sar_win_if.sv
rtl/sar_csr_if.sv
rtl/sar_defect_if.sv
rtl/sar_seedrd_if.sv
rtl/sar_carry_if.sv
rtl/sar_corr_if.sv
rtl/sar_vtx_if.sv
rtl/sar_edge_if.sv
rtl/sar_uf_if.sv
