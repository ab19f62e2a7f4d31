-f rtl/sar_ingest.f
rtl/sar_seq.sv
rtl/bind/sar_ingest_chk.sv
rtl/bind/sar_ingest_extract_chk.sv
rtl/bind/sar_ingest_bind.sv
rtl/bind/sar_seq_chk.sv
rtl/bind/sar_seq_bind.sv
dv/unit/stream/tb_stream.sv
