-f rtl/ram_syn.f
-f rtl/sar_bpd_design.f
