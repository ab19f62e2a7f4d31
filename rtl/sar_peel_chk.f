rtl/bind/sar_peel_chk.sv
rtl/bind/sar_peel_ctx_chk.sv
rtl/bind/sar_peel_query_chk.sv
rtl/bind/sar_commit_chk.sv
rtl/bind/sar_peel_bind.sv
rtl/bind/sar_commit_bind.sv
