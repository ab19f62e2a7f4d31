-f rtl/sar_stream_chk.f
-f rtl/sar_graph_chk.f
-f rtl/sar_grow_chk.f
-f rtl/sar_uf_chk.f
-f rtl/sar_peel_chk.f
