# tclsh tools/clock_sdc.tcl SDC: prints the clocks of SDC alone, with their values worked out

set clocks {}

proc get_ports {patterns} {
  return $patterns
}

proc create_clock {args} {
  lappend ::clocks [list create_clock {*}$args]
}

# every other command of the constraints is passed over
proc unknown {args} {
  return {}
}

source [lindex $argv 0]
if {![llength $clocks]} {
  puts stderr "[lindex $argv 0]: no create_clock"
  exit 1
}
foreach clock $clocks {
  set ports [lindex $clock end]
  puts "[lrange $clock 0 end-1] \[get_ports {$ports}\]"
}
