rtl/bpd/sar_bpd_check_node.sv
rtl/bpd/sar_bpd_check.sv
