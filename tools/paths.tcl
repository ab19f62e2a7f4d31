# gatesyn timing of a finished netlist, as the synthesis reports time it, with the worst endpoint
# of each pin pattern; run as
#   gatesyn tools/paths.tcl NETLIST SDC TOP PATTERN..
# with SYNTH_LIBS in the environment

lassign $argv netlist sdc top
set patterns [lrange $argv 3 end]

foreach library $env(SYNTH_LIBS) {
  read_liberty $library
}
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

foreach pattern $patterns {
  set pins [get_pins -hierarchical $pattern]
  if {![llength $pins]} {
    error "no pin of $netlist matches $pattern"
  }
  puts "pattern $pattern"
  report_checks -to $pins -path_count 1 -format end
}
