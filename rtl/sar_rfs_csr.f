rtl/rfs/sar_rfs_csr_counter.sv
rtl/rfs/sar_rfs_csr.sv
