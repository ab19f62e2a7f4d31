rtl/bpd/sar_bpd_ingest.sv
