rtl/bpd/sar_bpd_seq.sv
