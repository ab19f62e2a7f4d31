rtl/rfs/sar_rfs_csr.sv
