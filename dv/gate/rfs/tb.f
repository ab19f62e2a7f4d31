+sar_ram_random
-f dv/gate/macros.f
rtl/ram/sim/fakeram7_2048x39.sv
dv/gate/rfs/tb_rfs_gate.sv
