[tasks]
control bounded phases
progress bounded grow_only
partition_root bounded data grow_only table
partition_merge bounded data grow_only table
lifecycle_root bounded data phases table
lifecycle_merge bounded data phases table
cover covers data grow_only
cover_stale covers data
cover_peel covers data
cover_abort covers data

[options]
control: mode bmc
control: depth 28
progress: mode bmc
progress: depth 27
partition_root: mode bmc
partition_root: depth 16
partition_merge: mode bmc
partition_merge: depth 16
lifecycle_root: mode bmc
lifecycle_root: depth 16
lifecycle_merge: mode bmc
lifecycle_merge: depth 16
cover: mode cover
cover: depth 15
cover_stale: mode cover
cover_stale: depth 15
cover_peel: mode cover
cover_peel: depth 20
cover_abort: mode cover
cover_abort: depth 19

[engines]
control: abc bmc3
progress: abc bmc3
table: smtbmc bitwuzla
covers: smtbmc yices

[script]
grow_only: read_slang -D FORMAL --top sar_uf_formal -G LIFECYCLE=0 -f sar_uf_formal.f
phases: read_slang -D FORMAL --top sar_uf_formal -f sar_uf_formal.f
cover_peel: read_slang -D FORMAL --top sar_uf_formal -G GUIDE=1 -f sar_uf_formal.f
cover_abort: read_slang -D FORMAL --top sar_uf_formal -G GUIDE=2 -f sar_uf_formal.f
cover_stale: read_slang -D FORMAL --top sar_uf_formal -G LIFECYCLE=0 -G LANE_CONTEXTS=2 -f sar_uf_formal.f
prep -top sar_uf_formal
memory_map
opt -fast
control: chformal -assert -remove */*f_root */*f_merge */*f_flags */*f_self
progress: chformal -assert -remove */*f_root */*f_merge */*f_flags */*f_self
progress: chformal -assert -remove */*f_abort_idle */*f_no_response_after_abort
data: setundef -zero -init
data: opt -fast
bounded: chformal -cover -remove
cover: chformal -cover -remove */*c_stale_root */*c_claim_during_find */*c_claim_during_path_find */*c_queued_at_growth_end */*c_peel_update
cover_stale: chformal -cover -remove */* */*c_stale_root %d
cover_peel: chformal -cover -remove */* */*c_claim_during_find */*c_claim_during_path_find */*c_peel_update %u %u %d
cover_abort: chformal -cover -remove */* */*c_queued_at_growth_end %d
table: chformal -assert -remove */*f_response_open */*f_unite_bound
table: chformal -assert -remove */*f_abort_idle */*f_no_response_after_abort
partition_root: chformal -assert -remove */*f_merge */*f_flags */*f_self
lifecycle_root: chformal -assert -remove */*f_merge */*f_flags */*f_self
partition_merge: chformal -assert -remove */*f_root
lifecycle_merge: chformal -assert -remove */*f_root

[file sar_uf_formal.f]
sar_pkg.sv
sar_ctrl_if.sv
sar_uf_if.sv
sar_ram_if.sv
sar_ram_pkg.sv
sar_ram_flop.sv
sar_ram_macro.sv
sar_ram_tiled.sv
sar_ram_sp.sv
sar_uf_pkg.sv
sar_uf_slot.sv
sar_uf_buffer.sv
sar_uf_bank.sv
sar_uf_commit.sv
sar_uf.sv
sar_uf_props.sv
sar_uf_formal.sv

[files]
rtl/sar_pkg.sv
rtl/sar_ctrl_if.sv
rtl/sar_uf_if.sv
rtl/sar_ram_if.sv
rtl/ram/sar_ram_pkg.sv
rtl/ram/sar_ram_flop.sv
rtl/ram/sar_ram_macro.sv
rtl/ram/sar_ram_tiled.sv
rtl/ram/sar_ram_sp.sv
rtl/sar_uf_pkg.sv
rtl/sar_uf_slot.sv
rtl/sar_uf_buffer.sv
rtl/sar_uf_bank.sv
rtl/sar_uf_commit.sv
rtl/sar_uf.sv
formal/uf/sar_uf_props.sv
formal/uf/sar_uf_formal.sv
