rtl/bpd/bind/sar_bpd_commit_chk.sv
rtl/bpd/bind/sar_bpd_commit_bind.sv
