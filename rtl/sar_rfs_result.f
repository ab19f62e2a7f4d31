rtl/rfs/sar_rfs_result.sv
