-f rtl/ram.f
-f rtl/sar_design.f
-f rtl/sar_rfs_design.f
-f rtl/sar_rfs_chk.f
dv/rfs/system/tb_rfs_system.sv
