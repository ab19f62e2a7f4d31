# sequencer proofs as file:task, for FORMAL_PROOFS in formal/formal.mk
FORMAL_PROOFS_RFS := \
  formal/rfs/sar_rfs_event.sby:prove_ports_all \
  formal/rfs/sar_rfs_event.sby:bmc_order \
  formal/rfs/sar_rfs_event.sby:prove_watched \
  formal/rfs/sar_rfs_event.sby:cover \
  formal/rfs/sar_rfs_round.sby:prove \
  formal/rfs/sar_rfs_round.sby:cover \
  formal/rfs/sar_rfs_round_queue.sby:prove \
  formal/rfs/sar_rfs_round_queue.sby:cover \
  formal/rfs/sar_rfs_core.sby:prove \
  formal/rfs/sar_rfs_core.sby:cover \
  formal/rfs/sar_rfs_core_cursor.sby:prove \
  formal/rfs/sar_rfs_core_cursor.sby:cover
