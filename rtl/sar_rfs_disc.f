rtl/rfs/sar_rfs_disc.sv
