# run from this folder: sby -f -d ../../../build/eqy/m39 m39.sby
# m39 resets ext_round_q to all ones, a value that every opening overwrites before extraction
# reads it, so this miter compares the two from reset. The defect store is cut out, its outputs
# shared by both copies and its inputs compared. Flops without a reset start at zero in both
# copies, because only the reset of ext_round_q differs.

[options]
mode prove

[engines]
# pdr alone does not close, so scorr first merges the flops that the two copies share
abc scorr; pdr

[script]
exec -expect-return 0 -- sed -e "357s/^\\( *\\)ext_round_q <= '0;$/\\1ext_round_q <= '1;/" -e 's/^module sar_ingest$/module sar_ingest_m39/' sar_ingest.sv > sar_ingest_m39.sv
exec -expect-return 0 -- sed -e 's/^module sar_ingest_ports$/module sar_ingest_ports_m39/' -e 's/sar_ingest u_ingest/sar_ingest_m39 u_ingest/' sar_ingest_ports.sv > sar_ingest_ports_m39.sv
exec -expect-return 0 -- grep -q "ext_round_q <= '1;" sar_ingest_m39.sv
exec -expect-return 0 -- grep -q 'sar_ingest_m39 u_ingest' sar_ingest_ports_m39.sv
read_slang -D RESET_FIRST --blackboxed-module sar_ram_flop --blackboxed-module sar_ram_tiled --top sar_ingest_ports --top sar_ingest_ports_m39 sar_pkg.sv sar_ctrl_if.sv sar_win_if.sv sar_csr_if.sv sar_defect_if.sv sar_seedrd_if.sv sar_carry_if.sv sar_ram_if.sv sar_ram_pkg.sv sar_ram_flop.sv sar_ram_macro.sv sar_ram_tiled.sv sar_ram_sp.sv sar_ram_model.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_64x256.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_256x256.sv fakeram7_2048x39.sv sar_ingest_extract.sv sar_ingest.sv sar_ingest_m39.sv sar_ingest_ports.sv sar_ingest_ports_m39.sv
proc
memory_map
opt_clean
flatten sar_ingest_ports sar_ingest_ports_m39
expose -evert sar_ingest_ports/t:sar_ram_flop sar_ingest_ports/t:sar_ram_tiled sar_ingest_ports_m39/t:sar_ram_flop sar_ingest_ports_m39/t:sar_ram_tiled
setundef -zero -init sar_ingest_ports sar_ingest_ports_m39
miter -equiv -flatten -make_assert sar_ingest_ports sar_ingest_ports_m39 miter
hierarchy -top miter
prep -top miter

# the outputs are compared once the first cycle has reset both copies
chformal -assert -skip 1

[files]
../../../rtl/sar_pkg.sv
../../../rtl/sar_ctrl_if.sv
../../../rtl/sar_win_if.sv
../../../rtl/sar_csr_if.sv
../../../rtl/sar_defect_if.sv
../../../rtl/sar_seedrd_if.sv
../../../rtl/sar_carry_if.sv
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
../../../rtl/sar_ingest_extract.sv
../../../rtl/sar_ingest.sv
sar_ingest_ports.sv
