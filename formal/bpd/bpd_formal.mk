# decoder proofs as file:task, for the formal-bpd group in formal/formal.mk
FORMAL_PROOFS_BPD := \
  formal/bpd/sar_bpd_ingest.sby:prove_count \
  formal/bpd/sar_bpd_ingest.sby:prove_queue \
  formal/bpd/sar_bpd_ingest.sby:prove_read \
  formal/bpd/sar_bpd_ingest.sby:prove_round \
  formal/bpd/sar_bpd_ingest.sby:prove_window \
  formal/bpd/sar_bpd_ingest.sby:cover \
  formal/bpd/sar_bpd_ingest.sby:cover_full \
  formal/bpd/sar_bpd_seq.sby:prove \
  formal/bpd/sar_bpd_seq.sby:cover \
  formal/bpd/sar_bpd_check_node.sby:prove \
  formal/bpd/sar_bpd_check_node.sby:cover
