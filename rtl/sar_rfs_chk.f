-f rtl/sar_rfs_disc_chk.f
-f rtl/sar_rfs_result_chk.f
-f rtl/sar_rfs_round_chk.f
-f rtl/sar_rfs_frame_chk.f
-f rtl/sar_rfs_core_chk.f
-f rtl/sar_rfs_event_chk.f
-f rtl/sar_rfs_csr_chk.f
