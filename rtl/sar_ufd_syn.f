-f rtl/ram_syn.f
-f rtl/sar_design.f
