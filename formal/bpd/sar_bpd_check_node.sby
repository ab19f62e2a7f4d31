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
read_slang -D FORMAL --top sar_bpd_check_node_formal -f sar_bpd_check_node_formal.f
prep -top sar_bpd_check_node_formal

[file sar_bpd_check_node_formal.f]
sar_bpd_pkg.sv
sar_bpd_check_node.sv
sar_bpd_check_node_formal.sv

[files]
rtl/bpd/sar_bpd_pkg.sv
rtl/bpd/sar_bpd_check_node.sv
formal/bpd/sar_bpd_check_node_formal.sv
