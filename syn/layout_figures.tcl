set figures_file [open $::env(REPORTS_DIR)/6_figures.txt w]

# worst slack by corner
foreach corner $::env(CORNERS) {
  puts $figures_file [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $figures_file [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# rst_n by corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set reset_paths [find_timing_paths -from [get_ports rst_n] -path_delay $delay \
      -corner $corner -sort_by_slack -group_path_count 1]
    if { [llength $reset_paths] > 0 } {
      set reset_slack [get_property [lindex $reset_paths 0] slack]
      puts $figures_file [format "rst_n_%s %s %.1f" $check $corner $reset_slack]
    }
  }
}

# routing
puts $figures_file "antennas [check_antennas]"
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $figures_file "unrouted $unrouted"
puts $figures_file "routed [design_is_routed]"

# area
set block [ord::get_db_block]
set micron [[[ord::get_db] getTech] getDbUnitsPerMicron]
set die [$block getDieArea]
puts $figures_file [format "die width %.2f" [expr {double([$die dx]) / $micron}]]
puts $figures_file [format "die height %.2f" [expr {double([$die dy]) / $micron}]]
puts $figures_file [format "utilization %.1f" [expr {100.0 * [rsz::utilization]}]]

close $figures_file
