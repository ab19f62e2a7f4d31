rtl/rfs/sar_rfs_frame.sv
