rtl/ram/sim/sar_ram_model.sv
rtl/ram/sim/fakeram7_128x64.sv
rtl/ram/sim/fakeram7_256x32.sv
rtl/ram/sim/fakeram7_64x21.sv
rtl/ram/sim/fakeram7_64x28.sv
