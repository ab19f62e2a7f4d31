-f rtl/sar_rfs_common.f
dv/unit/rfs_lattice/tb_rfs_lattice.sv
