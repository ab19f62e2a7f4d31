rtl/bind/sar_uf_chk.sv
rtl/bind/sar_uf_bank_chk.sv
rtl/bind/sar_uf_buffer_chk.sv
rtl/bind/sar_uf_bind.sv
