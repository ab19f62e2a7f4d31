rtl/bpd/sar_bpd_var_lane.sv
rtl/bpd/sar_bpd_var.sv
