rtl/sar_pkg.sv
rtl/sar_ctrl_if.sv
rtl/sar_carry_if.sv
rtl/sar_corr_if.sv
-f dv/gate/macros.f
dv/harness/sar_corr_mon.sv
dv/gate/sar_corr_mon_gate.sv
dv/gate/sar_corr_mon_gate_bind.sv
