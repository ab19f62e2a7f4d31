rtl/bpd/bind/sar_bpd_ingest_chk.sv
rtl/bpd/bind/sar_bpd_ingest_bind.sv
