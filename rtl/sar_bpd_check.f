rtl/bpd/sar_bpd_check.sv
