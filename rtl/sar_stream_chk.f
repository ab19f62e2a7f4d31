rtl/bind/sar_ingest_chk.sv
rtl/bind/sar_ingest_extract_chk.sv
rtl/bind/sar_ingest_bind.sv
rtl/bind/sar_seq_chk.sv
rtl/bind/sar_seq_bind.sv
rtl/bind/sar_csr_chk.sv
rtl/bind/sar_csr_counter_chk.sv
rtl/bind/sar_csr_bind.sv
