-f rtl/ram.f
rtl/sar_pkg.sv
rtl/sar_ctrl_if.sv
rtl/sar_seedrd_if.sv
rtl/sar_vtx_if.sv
rtl/sar_uf_if.sv
rtl/sar_corr_if.sv
rtl/sar_carry_if.sv
rtl/sar_csr_if.sv
-f rtl/sar_peel.f
-f rtl/sar_commit.f
-f rtl/sar_peel_chk.f
dv/unit/peel/tb_peel.sv
