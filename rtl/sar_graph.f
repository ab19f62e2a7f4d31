rtl/sar_pkg.sv
-f rtl/ram.f
rtl/sar_ctrl_if.sv
rtl/sar_csr_if.sv
rtl/sar_vtx_if.sv
rtl/sar_edge_if.sv
rtl/sar_graph_pkg.sv
rtl/sar_graph_bank.sv
rtl/sar_graph_sched.sv
rtl/sar_graph_lane.sv
rtl/sar_graph_vtx.sv
rtl/sar_graph.sv
