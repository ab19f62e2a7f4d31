set clock_period 1739
set io_max [expr {0.25 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [get_ports {req we addr[*] wdata[*]}]
set data_outputs [get_ports {rdata[*]}]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk $data_outputs
set_output_delay -min [expr {-$io_min}] -clock clk $data_outputs
