+sar_ram_random
-f rtl/sar_graph.f
-f rtl/sar_grow.f
-f rtl/sar_uf.f
-f rtl/sar_graph_chk.f
-f rtl/sar_grow_chk.f
-f rtl/sar_uf_chk.f
dv/unit/grow/tb_grow_ref_pkg.sv
dv/unit/grow/tb_grow_check_pkg.sv
dv/unit/core/tb_core.sv
