rtl/bind/sar_graph_chk.sv
rtl/bind/sar_graph_bind.sv
