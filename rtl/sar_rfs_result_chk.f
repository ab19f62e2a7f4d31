rtl/rfs/bind/sar_rfs_result_chk.sv
rtl/rfs/bind/sar_rfs_result_bind.sv
