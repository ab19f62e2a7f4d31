-f rtl/sar_common.f
rtl/sar_uf_pkg.sv
rtl/sar_graph_pkg.sv
rtl/sar_grow_pkg.sv
rtl/sar_ingest_extract.sv
rtl/sar_ingest.sv
rtl/sar_seq.sv
rtl/sar_csr_counter.sv
rtl/sar_csr.sv
rtl/sar_graph_bank.sv
rtl/sar_graph_sched.sv
rtl/sar_graph_lane.sv
rtl/sar_graph_vtx.sv
rtl/sar_graph.sv
rtl/sar_grow_spread.sv
rtl/sar_grow_walk.sv
rtl/sar_grow_lane.sv
rtl/sar_grow.sv
rtl/sar_uf_slot.sv
rtl/sar_uf_buffer.sv
rtl/sar_uf_bank.sv
rtl/sar_uf_commit.sv
rtl/sar_uf.sv
rtl/sar_peel_query.sv
rtl/sar_peel_ctx.sv
rtl/sar_peel.sv
rtl/sar_commit.sv
rtl/sar_ufd.sv
