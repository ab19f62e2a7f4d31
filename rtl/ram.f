rtl/sar_ram_if.sv
rtl/ram/sar_ram_pkg.sv
rtl/ram/sar_ram_flop.sv
rtl/ram/sar_ram_macro.sv
rtl/ram/sar_ram_tiled.sv
rtl/ram/sar_ram_sp.sv
rtl/ram/sar_ram_check.sv
rtl/ram/sim/sar_ram_model.sv
rtl/ram/sim/fakeram7_64x21.sv
rtl/ram/sim/fakeram7_64x25.sv
rtl/ram/sim/fakeram7_64x28.sv
rtl/ram/sim/fakeram7_64x256.sv
rtl/ram/sim/fakeram7_128x64.sv
rtl/ram/sim/fakeram7_256x32.sv
rtl/ram/sim/fakeram7_256x34.sv
rtl/ram/sim/fakeram7_256x256.sv
rtl/ram/sim/fakeram7_2048x39.sv
