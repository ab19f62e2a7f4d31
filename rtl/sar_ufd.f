-f rtl/ram.f
-f rtl/sar_design.f
