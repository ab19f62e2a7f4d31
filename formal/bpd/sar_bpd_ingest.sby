[tasks]
prove_count count
prove_queue queue
prove_read read
prove_round round
prove_window window
cover
cover_full full

[options]
prove_count: mode prove
prove_count: depth 1
prove_queue: mode prove
prove_queue: depth 1
prove_read: mode prove
prove_read: depth 1
prove_round: mode prove
prove_round: depth 1
prove_window: mode prove
prove_window: depth 1
cover: mode cover
cover: depth 12
cover_full: mode cover
cover_full: depth 40

[engines]
prove_count: smtbmc bitwuzla
prove_queue: smtbmc bitwuzla
prove_read: smtbmc bitwuzla
prove_round: smtbmc bitwuzla
prove_window: smtbmc bitwuzla
cover: smtbmc yices
cover_full: smtbmc yices

[script]
~full: read_slang -D FORMAL --top sar_bpd_ingest_formal -f sar_bpd_ingest_formal.f
full: read_slang -D FORMAL --top sar_bpd_ingest_formal -G GUIDED=1 -f sar_bpd_ingest_formal.f
prep -top sar_bpd_ingest_formal
count: chformal -assert -remove */*f_queue_entry */f_window_head */f_started */f_watched_entry */f_det_pending */f_det_watched */f_window_round */f_run_round */f_current_round */*f_queue_round */f_freed_in_window
queue: chformal -assert -remove */f_watched_entry */f_det_pending */f_det_watched */f_window_round */f_run_round */f_current_round */*f_queue_round */f_freed_in_window
read: chformal -assert -remove */f_window_round */f_run_round */f_current_round */*f_queue_round */f_freed_in_window
round: chformal -assert -remove */f_watched_entry */f_det_pending */f_det_watched */f_window_round */f_current_round */f_freed_in_window
window: chformal -assert -remove */f_watched_entry */f_det_pending */f_det_watched
cover: chformal -assert -remove
full: chformal -assert -remove
full: chformal -cover -remove */c_queue_full */c_watched_read */c_carry_read
cover: chformal -cover -remove */c_ring_full */c_freed_after_full
queue: chformal -assert2assume */f_stored */f_held */f_queued */f_ready */f_win_valid */f_free_held */f_run_state */f_run */f_run_shape */f_tail */f_write */f_now */f_carry */f_current */*f_queue_chain */f_watched_held
read: chformal -assert2assume */f_stored */f_held */f_queued */f_ready */f_win_valid */f_free_held */f_run_state */f_run */f_run_shape */f_tail */f_write */f_now */f_carry */f_current */*f_queue_chain */f_watched_held */*f_queue_entry */f_window_head */f_started
round: chformal -assert2assume */f_stored */f_held */f_queued */f_ready */f_win_valid */f_free_held */f_run_state */f_run */f_run_shape */f_tail */f_write */f_now */f_carry */f_current */*f_queue_chain */f_watched_held */*f_queue_entry */f_window_head */f_started
window: chformal -assert2assume */f_stored */f_held */f_queued */f_ready */f_win_valid */f_free_held */f_run_state */f_run */f_run_shape */f_tail */f_write */f_now */f_carry */f_current */*f_queue_chain */f_watched_held */*f_queue_entry */f_window_head */f_started */f_run_round */*f_queue_round
memory_map
opt -fast

[file sar_bpd_ingest_formal.f]
sar_bpd_pkg.sv
sar_bpd_win_if.sv
sar_bpd_det_if.sv
sar_bpd_free_if.sv
sar_bpd_evt_if.sv
sar_bpd_ingest.sv
sar_bpd_ingest_formal.sv

[files]
rtl/bpd/sar_bpd_pkg.sv
rtl/bpd/sar_bpd_win_if.sv
rtl/bpd/sar_bpd_det_if.sv
rtl/bpd/sar_bpd_free_if.sv
rtl/bpd/sar_bpd_evt_if.sv
rtl/bpd/sar_bpd_ingest.sv
formal/bpd/sar_bpd_ingest_formal.sv
