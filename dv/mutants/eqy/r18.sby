# run from this folder: sby -f -d ../../../build/eqy/r18 r18.sby
# r18 resets port_at_cursor_q to all ones. The flags are read only while the core runs, and the
# start that leaves the stopped state clears them, so this miter compares the two from reset. The
# program RAMs are cut out, their read data shared by both copies and their inputs compared.
# Flops without a reset start at zero in both copies, because only the reset of the flags
# differs.

[options]
mode prove

[engines]
# scorr merges the flops that the two copies share before pdr runs
abc scorr; pdr

[script]
exec -expect-return 0 -- sed -e "339s/^\\( *\\)port_at_cursor_q <= '0;$/\\1port_at_cursor_q <= '1;/" sar_rfs_core.sv > sar_rfs_core_r18.sv
exec -expect-return 0 -- test "$(diff sar_rfs_core.sv sar_rfs_core_r18.sv | grep -v '^[<>-]')" = 339c339
exec -expect-return 0 -- test "$(sed -n 339p sar_rfs_core_r18.sv)" = "      port_at_cursor_q <= '1;"
exec -expect-return 0 -- sed -i -e 's/^module sar_rfs_core$/module sar_rfs_core_r18/' sar_rfs_core_r18.sv
exec -expect-return 0 -- sed -e 's/^module sar_rfs_core_ports$/module sar_rfs_core_ports_r18/' -e 's/sar_rfs_core u_core/sar_rfs_core_r18 u_core/' sar_rfs_core_ports.sv > sar_rfs_core_ports_r18.sv
exec -expect-return 0 -- grep -q '^module sar_rfs_core_r18$' sar_rfs_core_r18.sv
exec -expect-return 0 -- grep -q 'sar_rfs_core_r18 u_core' sar_rfs_core_ports_r18.sv
read_slang -D RESET_FIRST --blackboxed-module sar_ram_flop --blackboxed-module sar_ram_tiled --top sar_rfs_core_ports --top sar_rfs_core_ports_r18 sar_rfs_pkg.sv sar_rfs_ctl_if.sv sar_rfs_win_if.sv sar_rfs_evq_if.sv sar_rfs_pend_if.sv sar_rfs_cond_if.sv sar_rfs_frm_if.sv sar_rfs_cnt_if.sv sar_ram_if.sv sar_ram_pkg.sv sar_ram_flop.sv sar_ram_macro.sv sar_ram_tiled.sv sar_ram_sp.sv sar_ram_model.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_64x256.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_256x256.sv fakeram7_2048x39.sv sar_rfs_core_pkg.sv sar_rfs_core_fetch.sv sar_rfs_core.sv sar_rfs_core_r18.sv sar_rfs_core_ports.sv sar_rfs_core_ports_r18.sv
proc
memory_map
opt_clean
flatten sar_rfs_core_ports sar_rfs_core_ports_r18
expose -evert sar_rfs_core_ports/t:sar_ram_flop sar_rfs_core_ports/t:sar_ram_tiled sar_rfs_core_ports_r18/t:sar_ram_flop sar_rfs_core_ports_r18/t:sar_ram_tiled
setundef -zero -init sar_rfs_core_ports sar_rfs_core_ports_r18
miter -equiv -flatten -make_assert sar_rfs_core_ports sar_rfs_core_ports_r18 miter
hierarchy -top miter
prep -top miter

# the outputs are compared once the first cycle has reset both copies
chformal -assert -skip 1

[files]
../../../rtl/rfs/sar_rfs_pkg.sv
../../../rtl/rfs/sar_rfs_ctl_if.sv
../../../rtl/rfs/sar_rfs_win_if.sv
../../../rtl/rfs/sar_rfs_evq_if.sv
../../../rtl/rfs/sar_rfs_pend_if.sv
../../../rtl/rfs/sar_rfs_cond_if.sv
../../../rtl/rfs/sar_rfs_frm_if.sv
../../../rtl/rfs/sar_rfs_cnt_if.sv
../../../rtl/sar_ram_if.sv
../../../rtl/ram/sar_ram_pkg.sv
../../../rtl/ram/sar_ram_flop.sv
../../../rtl/ram/sar_ram_macro.sv
../../../rtl/ram/sar_ram_tiled.sv
../../../rtl/ram/sar_ram_sp.sv
../../../rtl/ram/sim/sar_ram_model.sv
../../../rtl/ram/sim/fakeram7_64x21.sv
../../../rtl/ram/sim/fakeram7_64x25.sv
../../../rtl/ram/sim/fakeram7_64x28.sv
../../../rtl/ram/sim/fakeram7_64x256.sv
../../../rtl/ram/sim/fakeram7_128x64.sv
../../../rtl/ram/sim/fakeram7_256x32.sv
../../../rtl/ram/sim/fakeram7_256x34.sv
../../../rtl/ram/sim/fakeram7_256x256.sv
../../../rtl/ram/sim/fakeram7_2048x39.sv
../../../rtl/rfs/sar_rfs_core_pkg.sv
../../../rtl/rfs/sar_rfs_core_fetch.sv
../../../rtl/rfs/sar_rfs_core.sv
sar_rfs_core_ports.sv
