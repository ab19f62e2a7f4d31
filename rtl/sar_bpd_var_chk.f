rtl/bpd/bind/sar_bpd_var_chk.sv
rtl/bpd/bind/sar_bpd_var_bind.sv
