rtl/sar_commit.sv
