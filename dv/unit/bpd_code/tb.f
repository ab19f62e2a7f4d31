rtl/bpd/sar_bpd_pkg.sv
dv/unit/bpd_code/tb_bpd_code.sv
