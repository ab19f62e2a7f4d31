-f rtl/sar_bpd_ingest_chk.f
-f rtl/sar_bpd_seq_chk.f
-f rtl/sar_bpd_check_chk.f
-f rtl/sar_bpd_var_chk.f
-f rtl/sar_bpd_commit_chk.f
-f rtl/sar_bpd_csr_chk.f
