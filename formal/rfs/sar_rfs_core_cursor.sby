[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top sar_rfs_core_cursor_formal -f sar_rfs_core_cursor_formal.f
prep -top sar_rfs_core_cursor_formal

[file sar_rfs_core_cursor_formal.f]
sar_rfs_pkg.sv
sar_rfs_evq_if.sv
sar_rfs_cnt_if.sv
sar_rfs_pend_if.sv
sar_rfs_cond_if.sv
sar_rfs_frm_if.sv
sar_rfs_ctl_if.sv
sar_rfs_win_if.sv
sar_ram_if.sv
sar_ram_pkg.sv
sar_ram_flop.sv
sar_ram_macro.sv
sar_ram_tiled.sv
sar_ram_sp.sv
fakeram7_2048x39.sv
sar_rfs_core_pkg.sv
sar_rfs_core_fetch.sv
sar_rfs_core.sv
sar_rfs_core_cursor_formal.sv

[files]
rtl/rfs/sar_rfs_pkg.sv
rtl/rfs/sar_rfs_evq_if.sv
rtl/rfs/sar_rfs_cnt_if.sv
rtl/rfs/sar_rfs_pend_if.sv
rtl/rfs/sar_rfs_cond_if.sv
rtl/rfs/sar_rfs_frm_if.sv
rtl/rfs/sar_rfs_ctl_if.sv
rtl/rfs/sar_rfs_win_if.sv
rtl/sar_ram_if.sv
rtl/ram/sar_ram_pkg.sv
rtl/ram/sar_ram_flop.sv
rtl/ram/sar_ram_macro.sv
rtl/ram/sar_ram_tiled.sv
rtl/ram/sar_ram_sp.sv
formal/rfs/fakeram7_2048x39.sv
rtl/rfs/sar_rfs_core_pkg.sv
rtl/rfs/sar_rfs_core_fetch.sv
rtl/rfs/sar_rfs_core.sv
formal/rfs/sar_rfs_core_cursor_formal.sv
