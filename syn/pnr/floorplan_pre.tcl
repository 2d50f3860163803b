source [file join [file dirname [info script]] data_pins_only.tcl]

# KEPT MODULES
# Buffers, clock trees and new logic keep to one side of each kept module's
# ports, and the copies of a module stay alike, so that the routed netlist
# has the modules and ports of the synthesized one for the equivalence jobs.
# The setting is stored in the design and holds for every later stage.
set_opt_config -keep_module_ports 1 -share_modules 1

# UNREAD PORTS OF KEPT MODULES
# A kept module's input that nothing inside reads, or an output that nothing
# outside reads, leaves the logic that drives it without a load, and the
# removal of dead logic at the start of the floorplan would take that logic
# out. The net at the module's pin would then have no source, and the
# equivalence jobs that compare the pin against the RTL refuse such a
# netlist. These nets are marked dont_touch, which keeps their drivers.
# They have no sink, so nothing is timed or buffered on them.
proc ia_unread_module_ports {} {
  set nets {}
  foreach modinst [[ord::get_db_block] getModInsts] {
    foreach moditerm [$modinst getModITerms] {
      set modnet [$moditerm getModNet]
      if {$modnet eq "NULL"} {
        set modnet [$moditerm getChildModNet]
      }
      if {$modnet eq "NULL"} {
        continue
      }
      set net [$modnet findRelatedNet]
      if {$net eq "NULL" || [$net isDoNotTouch]} {
        continue
      }
      set driven 0
      set read 0
      foreach iterm [$net getITerms] {
        if {[$iterm getIoType] eq "OUTPUT"} {
          set driven 1
        } else {
          set read 1
        }
      }
      foreach port [$net getBTerms] {
        if {[$port getIoType] eq "INPUT"} {
          set driven 1
        } else {
          set read 1
        }
      }
      if {$driven && !$read} {
        $net setDoNotTouch 1
        lappend nets [$net getName]
      }
    }
  }
  return $nets
}

set ia_kept_nets [ia_unread_module_ports]
puts "dont_touch on [llength $ia_kept_nets] nets that reach only unread ports of kept modules"
