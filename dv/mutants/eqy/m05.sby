# run from this folder: sby -f -d ../../../build/eqy/m05 m05.sby
# m05 resets query_hold_q to 1, which differs only in the cycle after a reset, when no job holds
# a query, so this miter compares the two from reset. The list walker is cut out, its outputs
# shared by both copies and its inputs compared, because it is the same module in both.

[options]
mode prove

[engines]
# pdr alone does not close, so scorr first merges the flops that the two copies share
abc scorr; pdr

[script]
exec -expect-return 0 -- sed -e "s/^\\( *\\)query_hold_q <= 1'b0;$/\\1query_hold_q <= 1'b1;/" -e 's/^module sar_grow_lane$/module sar_grow_lane_m05/' sar_grow_lane.sv > sar_grow_lane_m05.sv
exec -expect-return 0 -- sed -e 's/^module sar_grow_lane_ports$/module sar_grow_lane_ports_m05/' -e 's/sar_grow_lane u_lane/sar_grow_lane_m05 u_lane/' sar_grow_lane_ports.sv > sar_grow_lane_ports_m05.sv
exec -expect-return 0 -- grep -q "query_hold_q <= 1'b1;" sar_grow_lane_m05.sv
exec -expect-return 1 -- grep -q "query_hold_q <= 1'b0;" sar_grow_lane_m05.sv
exec -expect-return 0 -- grep -q 'sar_grow_lane_m05 u_lane' sar_grow_lane_ports_m05.sv
read_slang -D RESET_FIRST --blackboxed-module sar_grow_walk --top sar_grow_lane_ports --top sar_grow_lane_ports_m05 sar_pkg.sv sar_grow_pkg.sv sar_ram_if.sv sar_ram_pkg.sv sar_ram_flop.sv sar_ram_macro.sv sar_ram_tiled.sv sar_ram_sp.sv sar_ram_check.sv sar_ram_model.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_64x256.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_256x256.sv fakeram7_2048x39.sv sar_grow_walk.sv sar_grow_lane.sv sar_grow_lane_m05.sv sar_grow_lane_ports.sv sar_grow_lane_ports_m05.sv
proc
memory_map
opt_clean
flatten sar_grow_lane_ports sar_grow_lane_ports_m05
expose -evert sar_grow_lane_ports/t:sar_grow_walk sar_grow_lane_ports_m05/t:sar_grow_walk
miter -equiv -flatten -make_assert sar_grow_lane_ports sar_grow_lane_ports_m05 miter
hierarchy -top miter
prep -top miter

# the outputs are compared once the first cycle has reset both copies
chformal -assert -skip 1

[files]
../../../rtl/sar_pkg.sv
../../../rtl/sar_grow_pkg.sv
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
../../../rtl/sar_grow_walk.sv
../../../rtl/sar_grow_lane.sv
sar_grow_lane_ports.sv
