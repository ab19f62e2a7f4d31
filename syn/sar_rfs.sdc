set clock_period 1739
set io_max [expr {0.25 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [get_ports {
  s_iq_tvalid s_iq_tdata[*]
  m_syn_x_tready m_syn_z_tready
  s_rec_x_tvalid s_rec_x_tdata[*] s_rec_x_tlast
  s_rec_z_tvalid s_rec_z_tdata[*] s_rec_z_tlast
  trig_in
  psel penable pwrite paddr[*] pwdata[*] pstrb[*] pprot[*]
}]
set data_outputs [get_ports {
  s_iq_tready s_rec_x_tready s_rec_z_tready
  m_syn_x_tvalid m_syn_x_tdata[*] m_syn_z_tvalid m_syn_z_tdata[*]
  ev_valid[*] ev_mask[*] ev_code[*] irq
  prdata[*] pready pslverr
}]

# neighbours launch and capture with registers on clk
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk $data_outputs
set_output_delay -min [expr {-$io_min}] -clock clk $data_outputs

# rst_n has no input delay here because it reaches every register unbuffered until placement
# builds its tree. The three tready outputs follow rst_n and are timed by their output delays.
