rtl/bpd/bind/sar_bpd_check_chk.sv
rtl/bpd/bind/sar_bpd_check_bind.sv
