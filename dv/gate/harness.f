rtl/sar_pkg.sv
rtl/sar_ctrl_if.sv
rtl/sar_carry_if.sv
rtl/sar_corr_if.sv
rtl/ram/sim/sar_ram_model.sv
rtl/ram/sim/fakeram7_128x64.sv
rtl/ram/sim/fakeram7_256x32.sv
rtl/ram/sim/fakeram7_64x21.sv
rtl/ram/sim/fakeram7_64x28.sv
dv/harness/sar_corr_mon.sv
dv/gate/sar_corr_mon_gate.sv
dv/gate/sar_corr_mon_gate_bind.sv
