set clock_period 1739
set io_max [expr {0.25 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [get_ports {
  s_axis_tvalid s_axis_tdata[*] m_axis_tready
  psel penable pwrite paddr[*] pwdata[*] pstrb[*] pprot[*]
}]
set data_outputs [get_ports {
  s_axis_tready m_axis_tvalid m_axis_tdata[*] m_axis_tlast
  prdata[*] pready pslverr irq
}]

# neighbours launch and capture with registers on clk
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk $data_outputs
set_output_delay -min [expr {-$io_min}] -clock clk $data_outputs

# rst_n has no input delay here because it reaches every register unbuffered until placement
# builds its tree. The layout adds the delays of rst_n from that step on (reset_timing.tcl).
# s_axis_tready, m_axis_tvalid, m_axis_tlast, the APB outputs and irq follow rst_n through gates
# and are timed by their output delays.
