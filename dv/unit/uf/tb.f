-f rtl/sar_uf.f
-f rtl/sar_uf_chk.f
+sar_ram_random
dv/unit/uf/tb_uf.sv
