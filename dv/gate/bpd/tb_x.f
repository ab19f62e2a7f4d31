+sar_ram_random
+define+BPD_CHECK_TYPE=0
rtl/ram/sim/sar_ram_model.sv
rtl/ram/sim/fakeram7_64x28.sv
dv/gate/bpd/tb_bpd_gate.sv
