# run from this folder: sby -f -d ../../../build/eqy/r02 r02.sby
# r02 ties off the XOR that sinks the unread beat bits for lint. Nothing reads it, and this
# miter compares the two from reset like the other rows. The weight and threshold RAMs are cut
# out, their read data shared by both copies and their inputs compared, to keep two copies of the
# tables out of the miter. Flops without a reset start at zero in both copies, because only the
# tie-off differs.

[options]
mode prove

[engines]
# scorr merges the flops that the two copies share before pdr runs
abc scorr; pdr

[script]
exec -expect-return 0 -- sed -e "s/^\\( *\\)assign unused = \\^s_iq_tdata\\[ILsb-1:QubitFieldWidth\\];$/\\1assign unused = '0;/" sar_rfs_disc.sv > sar_rfs_disc_r02.sv
exec -expect-return 0 -- test "$(diff sar_rfs_disc.sv sar_rfs_disc_r02.sv | grep -v '^[<>-]')" = 120c120
exec -expect-return 0 -- grep -qx "  assign unused = '0;" sar_rfs_disc_r02.sv
exec -expect-return 0 -- sed -i -e 's/^module sar_rfs_disc$/module sar_rfs_disc_r02/' sar_rfs_disc_r02.sv
exec -expect-return 0 -- sed -e 's/^module sar_rfs_disc_ports$/module sar_rfs_disc_ports_r02/' -e 's/sar_rfs_disc u_disc/sar_rfs_disc_r02 u_disc/' sar_rfs_disc_ports.sv > sar_rfs_disc_ports_r02.sv
exec -expect-return 0 -- grep -q '^module sar_rfs_disc_r02$' sar_rfs_disc_r02.sv
exec -expect-return 0 -- grep -q 'sar_rfs_disc_r02 u_disc' sar_rfs_disc_ports_r02.sv
read_slang -D RESET_FIRST --blackboxed-module sar_ram_flop --blackboxed-module sar_ram_tiled --top sar_rfs_disc_ports --top sar_rfs_disc_ports_r02 sar_rfs_pkg.sv sar_rfs_res_if.sv sar_rfs_tab_if.sv sar_rfs_cnt_if.sv sar_ram_if.sv sar_ram_pkg.sv sar_ram_flop.sv sar_ram_macro.sv sar_ram_tiled.sv sar_ram_sp.sv sar_ram_model.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_64x256.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_256x256.sv fakeram7_2048x39.sv sar_rfs_disc.sv sar_rfs_disc_r02.sv sar_rfs_disc_ports.sv sar_rfs_disc_ports_r02.sv
proc
memory_map
opt_clean
flatten sar_rfs_disc_ports sar_rfs_disc_ports_r02
expose -evert sar_rfs_disc_ports/t:sar_ram_flop sar_rfs_disc_ports/t:sar_ram_tiled sar_rfs_disc_ports_r02/t:sar_ram_flop sar_rfs_disc_ports_r02/t:sar_ram_tiled
setundef -zero -init sar_rfs_disc_ports sar_rfs_disc_ports_r02
miter -equiv -flatten -make_assert sar_rfs_disc_ports sar_rfs_disc_ports_r02 miter
hierarchy -top miter
prep -top miter

# the outputs are compared once the first cycle has reset both copies
chformal -assert -skip 1

[files]
../../../rtl/rfs/sar_rfs_pkg.sv
../../../rtl/rfs/sar_rfs_res_if.sv
../../../rtl/rfs/sar_rfs_tab_if.sv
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
../../../rtl/rfs/sar_rfs_disc.sv
sar_rfs_disc_ports.sv
