# Outputs of a unit that no other unit reads are kept with the logic that drives them, because
# each unit of the routed netlist is proven against its own RTL. Only these nets are left as they
# are, so the repairs still reach every net that is read.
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
