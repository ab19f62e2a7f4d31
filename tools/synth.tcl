# gatesyn synthesis of one build; run as
#   gatesyn tools/synth.tcl TOP FILELIST OUTDIR SDC THREADS [NAME=VALUE ..]
# with SYNTH_LIBS (macro libraries last) and SYNTH_DONT_USE in the environment. The modules named
# in SYNTH_UNITS stay in place with the ports of their text, and SYNTH_STAGES names a folder for
# the inner stages that guide the equivalence check.

lassign $argv top file_list out_dir sdc threads
set parameters [lrange $argv 5 end]

# file lists hold sources, comments and nested -f lists, paths from the current folder
proc list_sources {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set sources {}
  set nested 0
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    foreach word $line {
      if {$nested} {
        lappend sources {*}[list_sources $word]
        set nested 0
      } elseif {$word eq "-f"} {
        set nested 1
      } elseif {[string index $word 0] in {- +}} {
        error "$path: option $word is not read by the synthesis script"
      } else {
        lappend sources $word
      }
    }
  }
  if {$nested} {
    error "$path: -f without a list"
  }
  return $sources
}

foreach library $env(SYNTH_LIBS) {
  read_liberty $library
}
set_dont_use $env(SYNTH_DONT_USE)
set_thread_count $threads
set_design_rules -same_polarity

set units {}
if {[info exists env(SYNTH_UNITS)]} {
  set units $env(SYNTH_UNITS)
}
# each unit is built where it stands, and nothing crosses its ports, so it can be proved alone
if {[llength $units]} {
  set_keep_hierarchy -in_place {*}$units
}

set read_options [list -top $top]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}[list_sources $file_list]

read_sdc $sdc
set synth_options {}
if {[info exists env(SYNTH_STAGES)]} {
  lappend synth_options -stages $env(SYNTH_STAGES)
}
synthesize {*}$synth_options

file mkdir $out_dir
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt

write_netlist $out_dir/$top.v
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/failing.rpt
report_checks -path_count 10 -format end > $out_dir/endpoints.rpt
report_checks -path_count 10 > $out_dir/paths.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# the worst endpoint of each pin pattern in SYNTH_GROUPS
if {[info exists env(SYNTH_GROUPS)] && [llength $env(SYNTH_GROUPS)]} {
  file delete $out_dir/groups.rpt
  foreach pattern $env(SYNTH_GROUPS) {
    set pins [get_pins -hierarchical $pattern]
    if {![llength $pins]} {
      error "no pin matches $pattern"
    }
    report_checks -to $pins -path_count 1 -format end >> $out_dir/groups.rpt
  }
}
