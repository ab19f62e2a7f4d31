rtl/rfs/sar_rfs_pkg.sv
rtl/rfs/sar_rfs_res_if.sv
rtl/rfs/sar_rfs_evq_if.sv
rtl/rfs/sar_rfs_pend_if.sv
rtl/rfs/sar_rfs_cond_if.sv
rtl/rfs/sar_rfs_frm_if.sv
rtl/rfs/sar_rfs_sent_if.sv
rtl/rfs/sar_rfs_ctl_if.sv
rtl/rfs/sar_rfs_win_if.sv
rtl/rfs/sar_rfs_tab_if.sv
rtl/rfs/sar_rfs_grp_if.sv
rtl/rfs/sar_rfs_cnt_if.sv
