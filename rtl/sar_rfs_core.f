rtl/rfs/sar_rfs_core.sv
