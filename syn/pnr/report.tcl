# SUMMARY OF THE FINISHED LAYOUT
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(PNR_REPORT_DB) $::env(PNR_REPORT_SDC)

# Extracted parasitics where the final stage wrote them, else estimates from
# the placement.
set spef $::env(RESULTS_DIR)/[file rootname $::env(PNR_REPORT_DB)].spef
if { [file exists $spef] } {
  read_spef $spef
  set parasitics extracted
} else {
  estimate_parasitics -placement
  set parasitics placement_estimate
}
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set out [open $::env(PNR_REPORT_FILE) w]
puts $out "parasitics $parasitics"

# AREA AND CELLS
set die [$block getDieArea]
puts $out [format "die %.3f %.3f" \
  [expr {[$die dx] / double([$block getDbUnitsPerMicron])}] \
  [expr {[$die dy] / double([$block getDbUnitsPerMicron])}]]

set macros 0
set logic 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]]
             || [string match "DECAP*" [$master getName]] || [string match "FILLER*" [$master getName]] } {
    incr physical
  } else {
    incr logic
  }
}
puts $out "macros $macros"
puts $out "standard_cells $logic"
puts $out "physical_cells $physical"

# ROUTING
# A signal net that connects two or more pins must carry a routed wire.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
    if { $unrouted <= 20 } {
      puts $out "unrouted_net [$net getName]"
    }
  }
}
puts $out "signal_nets $nets"
puts $out "unrouted_nets $unrouted"

close $out

# TIMING
# All paths, then register to register, from inputs and to outputs apart.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set prefix $::env(PNR_REPORT_PATHS)_${corner}_${check}
    report_checks -path_delay $delay -corner $corner -group_path_count 20 -format end > $prefix.txt
    report_checks -path_delay $delay -corner $corner -group_path_count 3 -fields {fanout} >> $prefix.txt
    report_checks -path_delay $delay -corner $corner -from [all_registers] -to [all_registers] \
      -group_path_count 20 -format end > ${prefix}_internal.txt
    report_checks -path_delay $delay -corner $corner -from [all_registers] -to [all_registers] \
      -group_path_count 1 -fields {fanout} >> ${prefix}_internal.txt
    report_checks -path_delay $delay -corner $corner -from [all_inputs] \
      -group_path_count 20 -format end > ${prefix}_inputs.txt
    report_checks -path_delay $delay -corner $corner -to [all_outputs] \
      -group_path_count 20 -format end > ${prefix}_outputs.txt
  }
}
