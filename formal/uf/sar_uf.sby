[tasks]
control
progress
partition
lifecycle
cover

[options]
control: mode bmc
control: depth 28
progress: mode bmc
progress: depth 27
partition: mode bmc
partition: depth 14
lifecycle: mode bmc
lifecycle: depth 14
cover: mode cover
cover: depth 20

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
partition: read_slang -D FORMAL --top sar_uf_formal -G LIFECYCLE=0 -f sar_uf_formal.f
progress: read_slang -D FORMAL --top sar_uf_formal -G LIFECYCLE=0 -f sar_uf_formal.f
cover: read_slang -D FORMAL --top sar_uf_formal -G LIFECYCLE=0 -f sar_uf_formal.f
control: read_slang -D FORMAL --top sar_uf_formal -f sar_uf_formal.f
lifecycle: read_slang -D FORMAL --top sar_uf_formal -f sar_uf_formal.f
prep -top sar_uf_formal
memory_map
opt -fast
control: chformal -assert -remove */*f_root */*f_merge */*f_flags */*f_self
progress: chformal -assert -remove */*f_root */*f_merge */*f_flags */*f_self
progress: chformal -assert -remove */*f_abort_idle */*f_no_response_after_abort
partition: setundef -zero -init
lifecycle: setundef -zero -init
cover: setundef -zero -init
partition: opt -fast
lifecycle: opt -fast
cover: opt -fast
partition: chformal -assert -remove */*f_response_open */*f_unite_bound
partition: chformal -assert -remove */*f_abort_idle */*f_no_response_after_abort
lifecycle: chformal -assert -remove */*f_response_open */*f_unite_bound
lifecycle: chformal -assert -remove */*f_abort_idle */*f_no_response_after_abort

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
