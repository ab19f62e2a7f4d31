-f rtl/sar_grow.f
-f rtl/sar_grow_chk.f
dv/unit/grow/tb_grow_ref_pkg.sv
dv/unit/grow/tb_grow_check_pkg.sv
dv/unit/grow/tb_grow_uf.sv
dv/unit/grow/tb_grow_graph.sv
dv/unit/grow/tb_grow.sv
