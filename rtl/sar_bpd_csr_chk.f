rtl/bpd/bind/sar_bpd_csr_chk.sv
rtl/bpd/bind/sar_bpd_csr_bind.sv
