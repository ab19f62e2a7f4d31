rtl/bpd/bind/sar_bpd_seq_chk.sv
rtl/bpd/bind/sar_bpd_seq_bind.sv
