rtl/sar_ram_if.sv
rtl/ram/sar_ram_pkg.sv
rtl/ram/sar_ram_flop.sv
rtl/ram/sar_ram_macro.sv
rtl/ram/sar_ram_tiled.sv
rtl/ram/sar_ram_sp.sv
