# run from this folder: sby -f -d ../../../build/eqy/m29 m29.sby
# m29 leaves query_hold_lane_q unreset, which only matters in states that reset never reaches,
# so this miter compares the two from reset. The lanes and the spreader are cut out, their
# outputs shared by both copies and their inputs compared, because they are the same modules.

[options]
mode prove

[engines]
# pdr alone does not close, so scorr first merges the flops that the two copies share
abc scorr; pdr

[script]
exec -expect-return 0 -- sed -e "s/^\\( *\\)query_hold_lane_q <= '0;$/\\1;/" -e 's/^module sar_grow$/module sar_grow_m29/' sar_grow.sv > sar_grow_m29.sv
exec -expect-return 0 -- sed -e 's/^module sar_grow_ports$/module sar_grow_ports_m29/' -e 's/sar_grow u_grow/sar_grow_m29 u_grow/' sar_grow_ports.sv > sar_grow_ports_m29.sv
exec -expect-return 1 -- grep -q "query_hold_lane_q <= '0" sar_grow_m29.sv
exec -expect-return 0 -- grep -q 'sar_grow_m29 u_grow' sar_grow_ports_m29.sv
read_slang -D RESET_FIRST --blackboxed-module sar_grow_lane --blackboxed-module sar_grow_spread --top sar_grow_ports --top sar_grow_ports_m29 sar_pkg.sv sar_grow_pkg.sv sar_ctrl_if.sv sar_defect_if.sv sar_vtx_if.sv sar_edge_if.sv sar_uf_if.sv sar_ram_if.sv sar_ram_pkg.sv sar_ram_flop.sv sar_ram_macro.sv sar_ram_tiled.sv sar_ram_sp.sv sar_ram_check.sv sar_ram_model.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_64x256.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_256x256.sv fakeram7_2048x39.sv sar_grow_spread.sv sar_grow_walk.sv sar_grow_lane.sv sar_grow.sv sar_grow_m29.sv sar_grow_ports.sv sar_grow_ports_m29.sv
proc
memory_map
opt_clean
flatten sar_grow_ports sar_grow_ports_m29
expose -evert sar_grow_ports/t:sar_grow_lane sar_grow_ports/t:sar_grow_spread sar_grow_ports_m29/t:sar_grow_lane sar_grow_ports_m29/t:sar_grow_spread
miter -equiv -flatten -make_assert sar_grow_ports sar_grow_ports_m29 miter
hierarchy -top miter
prep -top miter

# the outputs are compared once the first cycle has reset both copies
chformal -assert -skip 1

[files]
../../../rtl/sar_pkg.sv
../../../rtl/sar_grow_pkg.sv
../../../rtl/sar_ctrl_if.sv
../../../rtl/sar_defect_if.sv
../../../rtl/sar_vtx_if.sv
../../../rtl/sar_edge_if.sv
../../../rtl/sar_uf_if.sv
../../../rtl/sar_ram_if.sv
../../../rtl/ram/sar_ram_pkg.sv
../../../rtl/ram/sar_ram_flop.sv
../../../rtl/ram/sar_ram_macro.sv
../../../rtl/ram/sar_ram_tiled.sv
../../../rtl/ram/sar_ram_sp.sv
../../../rtl/ram/sar_ram_check.sv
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
../../../rtl/sar_grow_spread.sv
../../../rtl/sar_grow_walk.sv
../../../rtl/sar_grow_lane.sv
../../../rtl/sar_grow.sv
sar_grow_ports.sv
