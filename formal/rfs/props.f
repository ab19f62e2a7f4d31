formal/rfs/sar_rfs_event_props.sv
formal/rfs/sar_rfs_round_props.sv
formal/rfs/sar_rfs_round_queue_props.sv
formal/rfs/sar_rfs_core_props.sv
formal/rfs/sar_rfs_core_cursor_props.sv
formal/rfs/sar_rfs_props_bind.sv
