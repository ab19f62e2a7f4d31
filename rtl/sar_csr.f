rtl/sar_pkg.sv
rtl/sar_csr_if.sv
rtl/sar_csr_counter.sv
rtl/sar_csr.sv
