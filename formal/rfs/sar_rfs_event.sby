[tasks]
prove_ports_all ports
prove_order two order
bmc_order two order
prove_watched two watched
cover two

[options]
prove_watched: mode prove
prove_watched: depth 2
prove_order: mode prove
prove_order: depth 2
bmc_order: mode bmc
bmc_order: depth 7
prove_ports_all: mode prove
prove_ports_all: depth 2
cover: mode cover
cover: depth 24

[engines]
prove_watched: smtbmc bitwuzla
prove_ports_all: smtbmc bitwuzla
prove_order: smtbmc bitwuzla
bmc_order: abc bmc3
cover: smtbmc yices

[script]
~two: read_slang -D FORMAL --top sar_rfs_event_formal -f sar_rfs_event_formal.f
two: read_slang -D FORMAL --top sar_rfs_event_formal -G PUSH_PORTS=2 -f sar_rfs_event_formal.f
prep -top sar_rfs_event_formal
ports: chformal -assert -remove */f_leaves_* */f_first_* */f_second_* */*f_order */*f_stage_lead */*f_last*
order: chformal -assert -remove */f_leaves_* */f_first_* */f_second_* */f_full */f_empty */f_events_counted */f_idle_zero
watched: chformal -assert -remove */f_*second* */f_full */f_empty */f_events_counted */f_idle_zero */f_no_stray */f_flush_discards
watched: chformal -assert2assume */*f_queued */*f_pointers */*f_unused */*f_order */*f_stage_lead */*f_last*
memory_map
opt -fast

[file sar_rfs_event_formal.f]
sar_rfs_pkg.sv
sar_rfs_evq_if.sv
sar_rfs_cnt_if.sv
sar_rfs_event.sv
sar_rfs_event_formal.sv

[files]
rtl/rfs/sar_rfs_pkg.sv
rtl/rfs/sar_rfs_evq_if.sv
rtl/rfs/sar_rfs_cnt_if.sv
rtl/rfs/sar_rfs_event.sv
formal/rfs/sar_rfs_event_formal.sv
