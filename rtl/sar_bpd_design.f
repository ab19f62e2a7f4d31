-f rtl/sar_bpd_common.f
-f rtl/sar_bpd_ingest.f
-f rtl/sar_bpd_seq.f
-f rtl/sar_bpd_check.f
-f rtl/sar_bpd_var.f
-f rtl/sar_bpd_commit.f
-f rtl/sar_bpd_csr.f
rtl/bpd/sar_bpd.sv
