source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(PNR_REPORT_DB) $::env(PNR_REPORT_SDC)

# The floorplan turns recovery and removal checks off until the reset tree is
# built, and the SDC of every later stage carries that setting. They are
# turned on again here, so that the release of the reset is timed.
set ::sta_recovery_removal_checks_enabled 1

set failures {}
set lines {}

proc result {name value verdict} {
  global failures lines
  lappend lines [format "%-34s %-24s %s" $name $value $verdict]
  if {$verdict ne "met"} {
    lappend failures $name
  }
}

# PARASITICS
# The final stage writes extracted parasitics. The routed stage alone has
# only the global routes to estimate from.
set spef $::env(RESULTS_DIR)/[file rootname $::env(PNR_REPORT_DB)].spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics extracted
} elseif {$::env(PNR_REPORT_DB) eq "5_route.odb"} {
  estimate_parasitics -global_routing
  set parasitics global_route_estimate
} else {
  result parasitics "no $spef" missing
  set parasitics none
}
set_propagated_clock [all_clocks]

# ROUTING
# A signal net that connects two or more pins must carry a routed wire.
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}
if {$nets == 0} {
  result "unrouted signal nets" "no signal net" missing
} else {
  result "unrouted signal nets" "$unrouted of $nets" [expr {$unrouted == 0 ? "met" : "failed"}]
}

# ROUTER DRC
# The router writes the violations left at the end of the route. A report
# with text but no violation entry is not understood, which fails.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set channel [open $drc_report r]
  set drc_text [read $channel]
  close $channel
  set violations [regexp -all -line {^\s*violation type} $drc_text]
  if {$violations == 0 && [string trim $drc_text] ne ""} {
    result "router DRC violations" "unparsed $drc_report" missing
  } else {
    result "router DRC violations" $violations [expr {$violations == 0 ? "met" : "failed"}]
  }
} else {
  # The router may leave no report when no violation is left. Its count in
  # the stage's metrics is then the figure.
  set metrics $::env(LOG_DIR)/5_2_route.json
  set violations ""
  if {[file exists $metrics]} {
    set channel [open $metrics r]
    regexp {"detailedroute__route__drc_errors"\s*:\s*(\d+)} [read $channel] -> violations
    close $channel
  }
  if {$violations eq ""} {
    result "router DRC violations" "no $drc_report, no count in $metrics" missing
  } else {
    result "router DRC violations" "$violations (metrics)" [expr {$violations == 0 ? "met" : "failed"}]
  }
}

# PORT DELAYS
# Every port but the clock needs its own minimum and maximum delay.
# check_setup lists each port that lacks either, and prints nothing when
# all have both. Timing is updated at every corner first, because the
# library warnings of the first update would otherwise land in its report.
foreach corner $::env(CORNERS) {
  worst_slack -corner $corner -max
  worst_slack -corner $corner -min
}
set port_report $::env(REPORTS_DIR)/7_port_delays.rpt
check_setup -verbose -no_input_delay -no_output_delay > $port_report
set channel [open $port_report r]
set port_text [string trim [read $channel]]
close $channel
if {$port_text eq ""} {
  result "ports without min and max delay" 0 met
} else {
  puts $port_text
  set missing_ports [llength [regexp -all -inline -line {^  \S} $port_text]]
  result "ports without min and max delay" $missing_ports failed
}

# TIMING
# A corner without a timed path has no figure, which fails as well. The
# recovery and removal checks of the reset pins count as setup and hold. The
# worst paths go to a report of their own for each corner and check.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    set tns [total_negative_slack -corner $corner -$delay]
    if {![string is double -strict $slack] || abs($slack) > 1e20 || ![string is double -strict $tns]} {
      result "worst $check slack, $corner" "no timed path" missing
      continue
    }
    result "worst $check slack, $corner" [format "%.1f ps, TNS %.1f ps" $slack $tns] \
      [expr {$slack >= 0 ? "met" : "failed"}]
    set paths $::env(REPORTS_DIR)/7_${corner}_${check}.rpt
    report_checks -path_delay $delay -corner $corner -group_path_count 10 -sort_by_slack \
      -format summary > $paths
    report_checks -path_delay $delay -corner $corner -group_path_count 3 -fields {fanout} >> $paths
  }
}

# VERDICT
# A failed check or a missing figure ends the run with exit status 1.
set summary [join $lines "\n"]
puts "stage $::env(PNR_REPORT_DB), $parasitics parasitics"
puts $summary
set channel [open $::env(REPORTS_DIR)/7_signoff.txt w]
puts $channel "stage $::env(PNR_REPORT_DB), $parasitics parasitics"
puts $channel $summary
close $channel
if {[llength $failures] > 0} {
  puts "sign-off failed: [join $failures {, }]"
  exit 1
}
puts "sign-off met"
