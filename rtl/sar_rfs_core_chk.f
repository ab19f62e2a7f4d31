rtl/rfs/bind/sar_rfs_core_chk.sv
rtl/rfs/bind/sar_rfs_core_bind.sv
