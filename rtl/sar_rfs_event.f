rtl/rfs/sar_rfs_event.sv
