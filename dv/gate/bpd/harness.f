rtl/ram/sim/sar_ram_model.sv
rtl/ram/sim/fakeram7_64x28.sv
dv/gate/bpd/sar_bpd_cover_flags.sv
