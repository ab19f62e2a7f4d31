rtl/rfs/bind/sar_rfs_event_chk.sv
rtl/rfs/bind/sar_rfs_event_bind.sv
