-f dv/gate/macros.f
rtl/ram/sim/fakeram7_2048x39.sv
