`verilator_config

// a row of macros is wider than the word, and its top bits are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/sar_ram_tiled.sv" -match "*'wide_rdata'*"

// shared constants and lattice functions, each unit uses a part of them
lint_off -rule UNUSEDPARAM -file "*rtl/sar_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_pkg.sv"

// no C++ code refers to this interface signal
lint_off -rule SYMRSVDWORD -file "*rtl/sar_ctrl_if.sv" -match "*'abort'*"

// response and record structs serve every operation, and each client reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_grow_lane.sv" -match "*'uf_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_grow_lane.sv" -match "*'edge_rsp_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_grow_lane.sv" -match "*'retire_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_grow_pkg.sv" -match "*'rec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_peel_ctx.sv" -match "*'uf_rsp'*"

// the carry needs only the row and slot of the upper endpoint
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_commit.sv" -match "*'upper'*"

// the tag's spare bit separates the request kind from the reorder slot
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_peel_ctx.sv" -match "*'uf_rsp_tag'*"

// read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_peel_ctx.sv" -match "*'seed_odd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_peel_ctx.sv" -match "*'link_missing'*"

// the peeler tags an incident query with its context number only
lint_off -rule UNUSEDSIGNAL -file "*rtl/sar_vtx_if.sv" -match "*'rsp_tag'*"

// sequencer constants and lattice functions, each unit uses a part of them
lint_off -rule UNUSEDPARAM -file "*rtl/rfs/sar_rfs_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rfs/sar_rfs_pkg.sv"

// the sequencer ignores APB protection and the decoders' tlast, as the interface states
lint_off -rule UNUSEDSIGNAL -file "*rtl/rfs/sar_rfs.sv" -match "*'pprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rfs/sar_rfs.sv" -match "*'s_rec_?_tlast'*"

// decoder constants, code functions and register map, each unit uses a part of them
lint_off -rule UNUSEDPARAM -file "*rtl/bpd/sar_bpd_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bpd/sar_bpd_pkg.sv"

// the decoder ignores APB protection, as the interface states
lint_off -rule UNUSEDSIGNAL -file "*rtl/bpd/sar_bpd.sv" -match "*'pprot'*"

// the slot that travels with the messages is read by the bound checker only
lint_off -rule UNUSEDSIGNAL -file "*rtl/bpd/sar_bpd_c2v_if.sv" -match "*'slot'*"

// the window's ring entry matters to ingest only, and the end carries the whole descriptor
lint_off -rule UNUSEDSIGNAL -file "*rtl/bpd/sar_bpd_end_if.sv" -match "*'window'*"
