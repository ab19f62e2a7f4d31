rtl/bpd/sar_bpd_var.sv
