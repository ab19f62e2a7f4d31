`verilator_config

// a row of macros is wider than the word, and its top bits are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/sar_ram_tiled.sv" -match "*'wide_rdata'*"
