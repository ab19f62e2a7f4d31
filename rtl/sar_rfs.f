-f rtl/ram.f
-f rtl/sar_rfs_design.f
