-f rtl/sar_bpd.f
-f rtl/sar_bpd_chk.f
dv/bpd/system/tb_bpd_pair.sv
