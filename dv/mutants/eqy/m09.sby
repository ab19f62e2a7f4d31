# run from this folder: sby -f -d ../../../build/eqy/m09 m09.sby
# eqy compares from any state, and the entries that m09 leaves unreset differ only in states
# that reset never reaches, so this miter compares the two from reset

[options]
mode prove

[engines]
abc pdr

[script]
exec -expect-return 0 -- sed -e 's/^\( *\)stamp_age_q\[i\] <= .0.$/\1;/' -e 's/^module sar_seq$/module sar_seq_m09/' sar_seq.sv > sar_seq_m09.sv
exec -expect-return 0 -- sed -e 's/^module sar_seq_ports$/module sar_seq_ports_m09/' -e 's/sar_seq u_seq/sar_seq_m09 u_seq/' sar_seq_ports.sv > sar_seq_ports_m09.sv
exec -expect-return 1 -- grep -q 'stamp_age_q\[i\] <= ' sar_seq_m09.sv
exec -expect-return 0 -- grep -q 'sar_seq_m09 u_seq' sar_seq_ports_m09.sv
read_slang -D RESET_FIRST --top sar_seq_ports --top sar_seq_ports_m09 sar_pkg.sv sar_ctrl_if.sv sar_win_if.sv sar_csr_if.sv sar_seq.sv sar_seq_m09.sv sar_seq_ports.sv sar_seq_ports_m09.sv
proc
memory_map
opt_clean
miter -equiv -flatten -make_assert sar_seq_ports sar_seq_ports_m09 miter
hierarchy -top miter
prep -top miter

# the outputs are compared once the first cycle has reset both copies
chformal -assert -skip 1

[files]
../../../rtl/sar_pkg.sv
../../../rtl/sar_ctrl_if.sv
../../../rtl/sar_win_if.sv
../../../rtl/sar_csr_if.sv
../../../rtl/sar_seq.sv
sar_seq_ports.sv
