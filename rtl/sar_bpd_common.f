rtl/bpd/sar_bpd_pkg.sv
rtl/bpd/sar_bpd_slot_if.sv
rtl/bpd/sar_bpd_c2v_if.sv
rtl/bpd/sar_bpd_v2c_if.sv
rtl/bpd/sar_bpd_pass_if.sv
rtl/bpd/sar_bpd_det_if.sv
rtl/bpd/sar_bpd_win_if.sv
rtl/bpd/sar_bpd_free_if.sv
rtl/bpd/sar_bpd_end_if.sv
rtl/bpd/sar_bpd_dec_if.sv
rtl/bpd/sar_bpd_cfg_if.sv
rtl/bpd/sar_bpd_evt_if.sv
