rtl/rfs/sar_rfs_round.sv
