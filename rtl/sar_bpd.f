-f rtl/ram.f
-f rtl/sar_bpd_design.f
