-f rtl/sar_rfs_common.f
-f rtl/sar_rfs_disc.f
-f rtl/sar_rfs_result.f
-f rtl/sar_rfs_round.f
-f rtl/sar_rfs_frame.f
-f rtl/sar_rfs_core.f
-f rtl/sar_rfs_event.f
-f rtl/sar_rfs_csr.f
rtl/rfs/sar_rfs.sv
