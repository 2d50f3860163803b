source [file join [file dirname [info script]] data_pins_only.tcl]

# UNREAD INPUTS OF KEPT MODULES
# A kept module's input that nothing inside reads leaves its driver without
# a load, and the removal of dead logic at the start of the floorplan would
# take that driver out. The net at the module's pin would then have no
# source, and the equivalence jobs that compare the pin against the RTL
# refuse such a netlist. These nets are marked dont_touch, which keeps their
# drivers. They have no sink, so nothing is timed or buffered on them.
proc ia_unread_module_inputs {} {
  set nets {}
  foreach modinst [[ord::get_db_block] getModInsts] {
    foreach moditerm [$modinst getModITerms] {
      set bterm [$moditerm getChildModBTerm]
      if {$bterm eq "NULL" || [$bterm getIoType] ne "INPUT"} {
        continue
      }
      set modnet [$moditerm getModNet]
      if {$modnet eq "NULL"} {
        continue
      }
      set net [$modnet findRelatedNet]
      if {$net eq "NULL" || [$net isDoNotTouch]} {
        continue
      }
      set read 0
      foreach iterm [$net getITerms] {
        if {[$iterm getIoType] ne "OUTPUT"} {
          set read 1
          break
        }
      }
      foreach port [$net getBTerms] {
        if {[$port getIoType] ne "INPUT"} {
          set read 1
        }
      }
      if {!$read} {
        $net setDoNotTouch 1
        lappend nets [$net getName]
      }
    }
  }
  return $nets
}

set ia_kept_nets [ia_unread_module_inputs]
puts "dont_touch on [llength $ia_kept_nets] nets that reach only unread inputs of kept modules"
