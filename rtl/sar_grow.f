rtl/sar_pkg.sv
rtl/sar_ctrl_if.sv
rtl/sar_defect_if.sv
rtl/sar_vtx_if.sv
rtl/sar_edge_if.sv
rtl/sar_uf_if.sv
-f rtl/ram.f
rtl/sar_grow_pkg.sv
rtl/sar_grow_spread.sv
rtl/sar_grow_walk.sv
rtl/sar_grow_lane.sv
rtl/sar_grow.sv
