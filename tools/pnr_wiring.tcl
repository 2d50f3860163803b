read_db $::env(RESULTS_DIR)/$::env(PNR_REPORT_DB)

# OPENS
# A net whose wire misses one of its pins still has a wire, so the sign-off
# count of unrouted nets cannot see it. check_wiring follows the metal of
# every net and counts opens, dead ends, rings and joints.
set faults [check_wiring]
if {![string is integer -strict $faults]} {
  puts "wiring check gave no count: $faults"
  exit 1
}
puts [format "%-34s %-24s %s" "wiring opens and dead ends" $faults \
  [expr {$faults == 0 ? "met" : "failed"}]]
if {$faults != 0} {
  exit 1
}
puts "wiring met"
