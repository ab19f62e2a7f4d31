# decoder proofs as file:task:time-out, for formal-bpd in formal/formal.mk
FORMAL_PROOFS_BPD := \
  formal/bpd/sar_bpd_ingest.sby:prove_count:120 \
  formal/bpd/sar_bpd_ingest.sby:prove_queue:60 \
  formal/bpd/sar_bpd_ingest.sby:prove_read:60 \
  formal/bpd/sar_bpd_ingest.sby:prove_round:180 \
  formal/bpd/sar_bpd_ingest.sby:prove_window:60 \
  formal/bpd/sar_bpd_ingest.sby:cover:60 \
  formal/bpd/sar_bpd_ingest.sby:cover_full:60 \
  formal/bpd/sar_bpd_seq.sby:prove:60 \
  formal/bpd/sar_bpd_seq.sby:cover:60 \
  formal/bpd/sar_bpd_check_node.sby:prove:60 \
  formal/bpd/sar_bpd_check_node.sby:cover:60
