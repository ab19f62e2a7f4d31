# run from the top of the tree: eqy -d build/eqy/m09 dv/mutants/eqy/m09.eqy

[gold]
read_slang --top sar_seq_ports rtl/sar_pkg.sv rtl/sar_ctrl_if.sv rtl/sar_win_if.sv rtl/sar_csr_if.sv rtl/sar_seq.sv dv/mutants/eqy/sar_seq_ports.sv
prep -top sar_seq_ports
memory_map
opt_clean

# the row's faulty line, applied as dv/mutants/run.py applies it
[gate]
exec -expect-return 0 -- mkdir -p build/eqy
exec -expect-return 0 -- sed 's/^\( *\)stamp_age_q\[i\] <= .0;$/\1;/' rtl/sar_seq.sv > build/eqy/sar_seq_m09.sv
exec -expect-return 1 -- cmp -s rtl/sar_seq.sv build/eqy/sar_seq_m09.sv
read_slang --top sar_seq_ports rtl/sar_pkg.sv rtl/sar_ctrl_if.sv rtl/sar_win_if.sv rtl/sar_csr_if.sv build/eqy/sar_seq_m09.sv dv/mutants/eqy/sar_seq_ports.sv
prep -top sar_seq_ports
memory_map
opt_clean

[strategy sby]
use sby
depth 4
engine abc pdr
