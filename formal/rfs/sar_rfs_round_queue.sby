[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top sar_rfs_round_queue_formal -f sar_rfs_round_queue_formal.f
prep -top sar_rfs_round_queue_formal
memory_map
opt -fast

[file sar_rfs_round_queue_formal.f]
sar_rfs_pkg.sv
sar_rfs_res_if.sv
sar_rfs_pend_if.sv
sar_rfs_sent_if.sv
sar_rfs_cnt_if.sv
sar_rfs_round_pending.sv
sar_rfs_round_queue.sv
sar_rfs_round.sv
sar_rfs_round_queue_formal.sv

[files]
rtl/rfs/sar_rfs_pkg.sv
rtl/rfs/sar_rfs_res_if.sv
rtl/rfs/sar_rfs_pend_if.sv
rtl/rfs/sar_rfs_sent_if.sv
rtl/rfs/sar_rfs_cnt_if.sv
rtl/rfs/sar_rfs_round_pending.sv
rtl/rfs/sar_rfs_round_queue.sv
rtl/rfs/sar_rfs_round.sv
formal/rfs/sar_rfs_round_queue_formal.sv
