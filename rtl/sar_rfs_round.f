rtl/rfs/sar_rfs_round_pending.sv
rtl/rfs/sar_rfs_round_queue.sv
rtl/rfs/sar_rfs_round.sv
