rtl/rfs/bind/sar_rfs_csr_chk.sv
rtl/rfs/bind/sar_rfs_csr_bind.sv
