formal/uf/sar_uf_props.sv
formal/uf/sar_uf_props_bind.sv
