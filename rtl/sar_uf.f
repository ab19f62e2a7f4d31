rtl/sar_pkg.sv
rtl/sar_ctrl_if.sv
rtl/sar_uf_if.sv
-f rtl/ram.f
rtl/sar_uf_pkg.sv
rtl/sar_uf_slot.sv
rtl/sar_uf_buffer.sv
rtl/sar_uf_bank.sv
rtl/sar_uf_commit.sv
rtl/sar_uf.sv
