rtl/sar_pkg.sv
dv/unit/lattice/tb_lattice.sv
dv/unit/lattice/lattice_dpi.cc
dv/model/sar_model.cc
