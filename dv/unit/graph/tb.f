+sar_ram_random
-f rtl/sar_graph.f
-f rtl/sar_graph_chk.f
dv/unit/graph/tb_graph.sv
