[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top sar_bpd_seq_formal -f sar_bpd_seq_formal.f
prep -top sar_bpd_seq_formal

[file sar_bpd_seq_formal.f]
sar_bpd_pkg.sv
sar_bpd_win_if.sv
sar_bpd_slot_if.sv
sar_bpd_pass_if.sv
sar_bpd_end_if.sv
sar_bpd_cfg_if.sv
sar_bpd_evt_if.sv
sar_bpd_seq.sv
sar_bpd_seq_formal.sv

[files]
rtl/bpd/sar_bpd_pkg.sv
rtl/bpd/sar_bpd_win_if.sv
rtl/bpd/sar_bpd_slot_if.sv
rtl/bpd/sar_bpd_pass_if.sv
rtl/bpd/sar_bpd_end_if.sv
rtl/bpd/sar_bpd_cfg_if.sv
rtl/bpd/sar_bpd_evt_if.sv
rtl/bpd/sar_bpd_seq.sv
formal/bpd/sar_bpd_seq_formal.sv
