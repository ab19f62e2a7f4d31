rtl/bpd/sar_bpd_commit.sv
