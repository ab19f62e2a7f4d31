# rst_n is launched by a register on clk outside the block, like the data inputs, and takes their
# delays. These are set only once placement starts to buffer it, because before that it drives
# every register directly and its timing would mislead every repair.
set reset_period [get_property [get_clocks clk] period]
set_input_delay -max [expr {0.25 * $reset_period}] -clock clk [get_ports rst_n]
set_input_delay -min 20 -clock clk [get_ports rst_n]
