+sar_ram_random
-f dv/gate/macros.f
dv/gate/tb_gate.sv
