# run from this folder: sby -f -d ../../../build/eqy/r03 r03.sby
# r03 fills entry 12 of the padded counter array from count[12], which does not exist. The read
# decode selects an entry only for words below WordCounters + Counters, so entries 12 to 15 never
# reach prdata. The miter compares the two from reset, and the decode registers, which have no
# reset, start at zero in both copies, because only the padding differs.

[options]
mode prove

[engines]
# scorr merges the flops that the two copies share before pdr runs
abc scorr; pdr

[script]
exec -expect-return 0 -- sed -e "s/^\\( *\\)counter_words\\[i\\] = (i < Counters) ? count\\[i\\] : '0;$/\\1counter_words[i] = (i <= Counters) ? count[i] : '0;/" sar_rfs_csr.sv > sar_rfs_csr_r03.sv
exec -expect-return 0 -- test "$(diff sar_rfs_csr.sv sar_rfs_csr_r03.sv | grep -v '^[<>-]')" = 364c364
exec -expect-return 0 -- grep -qx "      counter_words\\[i\\] = (i <= Counters) ? count\\[i\\] : '0;" sar_rfs_csr_r03.sv
exec -expect-return 0 -- sed -i -e 's/^module sar_rfs_csr$/module sar_rfs_csr_r03/' sar_rfs_csr_r03.sv
exec -expect-return 0 -- sed -e 's/^module sar_rfs_csr_ports$/module sar_rfs_csr_ports_r03/' -e 's/sar_rfs_csr u_csr/sar_rfs_csr_r03 u_csr/' sar_rfs_csr_ports.sv > sar_rfs_csr_ports_r03.sv
exec -expect-return 0 -- grep -q '^module sar_rfs_csr_r03$' sar_rfs_csr_r03.sv
exec -expect-return 0 -- grep -q 'sar_rfs_csr_r03 u_csr' sar_rfs_csr_ports_r03.sv
read_slang -D RESET_FIRST --top sar_rfs_csr_ports --top sar_rfs_csr_ports_r03 sar_rfs_pkg.sv sar_rfs_ctl_if.sv sar_rfs_win_if.sv sar_rfs_tab_if.sv sar_rfs_grp_if.sv sar_rfs_frm_if.sv sar_rfs_cnt_if.sv sar_rfs_csr_counter.sv sar_rfs_csr.sv sar_rfs_csr_r03.sv sar_rfs_csr_ports.sv sar_rfs_csr_ports_r03.sv
proc
memory_map
opt_clean
setundef -zero -init sar_rfs_csr_ports sar_rfs_csr_ports_r03
miter -equiv -flatten -make_assert sar_rfs_csr_ports sar_rfs_csr_ports_r03 miter
hierarchy -top miter
prep -top miter

# the outputs are compared once the first cycle has reset both copies
chformal -assert -skip 1

[files]
../../../rtl/rfs/sar_rfs_pkg.sv
../../../rtl/rfs/sar_rfs_ctl_if.sv
../../../rtl/rfs/sar_rfs_win_if.sv
../../../rtl/rfs/sar_rfs_tab_if.sv
../../../rtl/rfs/sar_rfs_grp_if.sv
../../../rtl/rfs/sar_rfs_frm_if.sv
../../../rtl/rfs/sar_rfs_cnt_if.sv
../../../rtl/rfs/sar_rfs_csr_counter.sv
../../../rtl/rfs/sar_rfs_csr.sv
sar_rfs_csr_ports.sv
