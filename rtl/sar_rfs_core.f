rtl/rfs/sar_rfs_core_pkg.sv
rtl/rfs/sar_rfs_core_fetch.sv
rtl/rfs/sar_rfs_core.sv
