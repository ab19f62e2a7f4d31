rtl/rfs/bind/sar_rfs_disc_chk.sv
rtl/rfs/bind/sar_rfs_disc_bind.sv
