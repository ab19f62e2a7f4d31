rtl/rfs/bind/sar_rfs_round_chk.sv
rtl/rfs/bind/sar_rfs_round_bind.sv
