-f rtl/ram.f
rtl/ram/sar_ram_flat.sv
