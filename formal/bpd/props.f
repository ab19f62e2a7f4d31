formal/bpd/sar_bpd_ingest_props.sv
formal/bpd/sar_bpd_check_node_props.sv
formal/bpd/sar_bpd_props_bind.sv
