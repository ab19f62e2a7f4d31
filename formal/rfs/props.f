formal/rfs/sar_rfs_event_props.sv
formal/rfs/sar_rfs_round_props.sv
formal/rfs/sar_rfs_core_props.sv
formal/rfs/sar_rfs_props_bind.sv
