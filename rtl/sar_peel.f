rtl/sar_peel_query.sv
rtl/sar_peel_ctx.sv
rtl/sar_peel.sv
