-f rtl/sar_csr.f
rtl/bind/sar_csr_chk.sv
rtl/bind/sar_csr_counter_chk.sv
rtl/bind/sar_csr_bind.sv
dv/unit/csr/tb_csr.sv
