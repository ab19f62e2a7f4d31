rtl/bpd/sar_bpd_csr_counter.sv
rtl/bpd/sar_bpd_csr.sv
