rtl/bpd/sar_bpd_csr.sv
