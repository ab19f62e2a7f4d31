# The units keep their modules and ports, the gates between rst_n and the registers stay, and no
# register is copied, because the equivalence check proves each unit and pairs its registers one
# to one. The settings are kept in the design for every later step.
set_opt_config -keep_module_ports 1 -keep_reset_gates 1 -copy_registers off
report_opt_config
