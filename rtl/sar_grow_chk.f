rtl/bind/sar_grow_chk.sv
rtl/bind/sar_grow_lane_chk.sv
rtl/bind/sar_grow_walk_chk.sv
rtl/bind/sar_grow_bind.sv
