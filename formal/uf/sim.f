-f dv/unit/uf/tb.f
-f formal/uf/props.f
