# ARGUMENTS
set top ""
set out ""
set sdc ""
set sources_list ""
set reset ""
set effort medium
set threads 1
set libs {}
set dont_use {}
set params {}
set includes {}
set libdirs {}
set keeps {}
set setup_margin 0

if {[llength $argv] % 2 != 0} {
  error "synth.tcl: options come in pairs, got: $argv"
}
foreach {key value} $argv {
  switch -- $key {
    -top      { set top $value }
    -out      { set out $value }
    -sdc      { set sdc $value }
    -sources  { set sources_list $value }
    -reset    { set reset $value }
    -effort   { set effort $value }
    -threads  { set threads $value }
    -lib      { lappend libs $value }
    -dont_use { lappend dont_use $value }
    -param    { lappend params $value }
    -include  { lappend includes $value }
    -libdir   { lappend libdirs $value }
    -keep     { lappend keeps $value }
    -setup_margin { set setup_margin $value }
    default   { error "synth.tcl: unknown option $key" }
  }
}
foreach {name value} [list -top $top -out $out -sdc $sdc -sources $sources_list] {
  if {$value eq ""} {
    error "synth.tcl: $name is required"
  }
}
if {[llength $libs] == 0} {
  error "synth.tcl: no -lib given"
}

# SOURCES
# One path a line; blank lines and lines starting with # are skipped.
set sources {}
set channel [open $sources_list r]
while {[gets $channel line] >= 0} {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  lappend sources $line
}
close $channel
if {[llength $sources] == 0} {
  error "synth.tcl: $sources_list names no source"
}

# LIBRARIES
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# DESIGN
set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach dir $libdirs {
  lappend read_options -library_dir $dir
}
foreach param $params {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options {*}$sources

if {$reset ne ""} {
  set_reset_inputs $reset
}
if {[llength $keeps] > 0} {
  set_keep_hierarchy {*}$keeps
}
# Registers hold the value of the source, so equivalence checks can pair them.
set_design_rules -same_polarity

read_sdc $sdc
# A margin in ps that every clock loses for setup. Synthesis spends all time
# left over on area, so only a margin shows how far the paths could go.
if {$setup_margin > 0} {
  set_clock_uncertainty -setup $setup_margin [all_clocks]
}
synthesize -effort $effort

# REPORTS
file mkdir $out
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
report_check_types > $out/design_rules.txt
write_netlist $out/netlist.v
