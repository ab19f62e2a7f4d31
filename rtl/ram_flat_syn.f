-f rtl/ram_syn.f
rtl/ram/sar_ram_flat.sv
