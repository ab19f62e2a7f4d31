# sequencer proofs as file:task:time-out, for FORMAL_PROOFS in formal/formal.mk
FORMAL_PROOFS_RFS := \
  formal/rfs/sar_rfs_event.sby:prove_ports_all:180 \
  formal/rfs/sar_rfs_event.sby:bmc_order:420 \
  formal/rfs/sar_rfs_event.sby:prove_watched:120 \
  formal/rfs/sar_rfs_event.sby:cover:180 \
  formal/rfs/sar_rfs_round.sby:prove:120 \
  formal/rfs/sar_rfs_round.sby:cover:120 \
  formal/rfs/sar_rfs_round_queue.sby:prove:60 \
  formal/rfs/sar_rfs_round_queue.sby:cover:60 \
  formal/rfs/sar_rfs_core.sby:prove:120 \
  formal/rfs/sar_rfs_core.sby:cover:60 \
  formal/rfs/sar_rfs_core_cursor.sby:prove:120 \
  formal/rfs/sar_rfs_core_cursor.sby:cover:60
