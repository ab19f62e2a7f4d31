# Each unit of the routed netlist is proven against its own RTL, and the top with the units as
# black boxes. Two kinds of unit output keep their nets as they are, and the repairs still reach
# every other net.

# outputs that no other unit reads, kept with the logic that drives them
set kept_outputs 0
foreach unit [[ord::get_db_block] getModInsts] {
  set module [$unit getMaster]
  foreach port [$unit getModITerms] {
    set inside [$port getChildModBTerm]
    if { [$inside getIoType] != "OUTPUT" || [$inside getModNet] == "NULL" } {
      continue
    }
    foreach pin [[$inside getModNet] getITerms] {
      set net [$pin getNet]
      if { $net == "NULL" || [$net isDoNotTouch] || [llength [$net getBTerms]] > 0 } {
        continue
      }
      set read_outside 0
      foreach load [$net getITerms] {
        if { [$load isInputSignal] && [[$load getInst] getModule] != $module } {
          set read_outside 1
          break
        }
      }
      if { !$read_outside } {
        $net setDoNotTouch 1
        incr kept_outputs
      }
    }
  }
}
puts "unit outputs kept unread: $kept_outputs"

# outputs copied from a signal whose complement is also an output
# Synthesis drives some outputs from one net through buffers and inverters. Without this, the
# repairs may feed a load in another unit from a new inverter on a sibling output, which is
# correct but cannot be proven with the unit as a black box. The source net itself stays free, so
# its loads can still be buffered.
proc cell_function {master} {
  set cell [lindex [get_lib_cells -quiet */[$master getName]] 0]
  if { $cell == "" } {
    return other
  }
  if { [get_property $cell is_buffer] } {
    return buffer
  }
  if { [get_property $cell is_inverter] } {
    return inverter
  }
  return other
}

proc net_driver {net} {
  foreach pin [$net getITerms] {
    if { [$pin isOutputSignal] } {
      return $pin
    }
  }
  return NULL
}

# source net and polarity of a net, back through buffers and inverters
proc copy_source {net} {
  set inverted 0
  while { [set driver [net_driver $net]] != "NULL" } {
    set function [cell_function [[$driver getInst] getMaster]]
    if { $function == "other" } {
      break
    }
    set input NULL
    foreach pin [[$driver getInst] getITerms] {
      if { [$pin isInputSignal] } {
        set input [$pin getNet]
      }
    }
    if { $input == "NULL" } {
      break
    }
    if { $function == "inverter" } {
      set inverted [expr { !$inverted }]
    }
    set net $input
  }
  return [list $net $inverted]
}

set kept_copies 0
foreach unit [[ord::get_db_block] getModInsts] {
  set copies [dict create]
  foreach port [$unit getModITerms] {
    set inside [$port getChildModBTerm]
    if { [$inside getIoType] != "OUTPUT" || [$inside getModNet] == "NULL" } {
      continue
    }
    foreach pin [[$inside getModNet] getITerms] {
      set net [$pin getNet]
      if { $net != "NULL" } {
        lassign [copy_source $net] source inverted
        dict lappend copies [$source getId] [list $net $inverted]
        break
      }
    }
  }
  dict for {source outputs} $copies {
    if { [llength [lsort -unique [lmap output $outputs { lindex $output 1 }]]] < 2 } {
      continue
    }
    foreach output $outputs {
      set net [lindex $output 0]
      if { [$net getId] != $source && ![$net isDoNotTouch] } {
        $net setDoNotTouch 1
        incr kept_copies
      }
    }
  }
}
puts "unit outputs kept as copies of a complemented source: $kept_copies"
