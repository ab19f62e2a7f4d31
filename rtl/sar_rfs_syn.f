-f rtl/ram_syn.f
-f rtl/sar_rfs_design.f
