-f rtl/ram.f
dv/unit/ram/tb_ram.sv
