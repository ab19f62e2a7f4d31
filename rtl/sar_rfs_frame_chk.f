rtl/rfs/bind/sar_rfs_frame_chk.sv
rtl/rfs/bind/sar_rfs_frame_bind.sv
