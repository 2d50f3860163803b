# The team's synthesis script, with the inner stages that guide eqcheck
# written to PNR_STAGES. The stages leave the netlist as it is. Registers are
# kept apart from constant, equal and unread ones, and undefined values are
# fixed at read time, so that the netlist stays close to the reference that
# gatesyn ref writes.
rename read_rtl read_rtl_as_given
proc read_rtl {args} {
  read_rtl_as_given -undefined fixed {*}$args
}

# The kept units keep the ports of the text, so that the equivalence check
# can pair them with the black boxes of gatesyn ref and take one unit at a
# time. No constant passes their borders.
rename set_keep_hierarchy set_keep_hierarchy_as_given
proc set_keep_hierarchy {args} {
  set_keep_hierarchy_as_given -ports {*}$args
}

# Registers that hold a constant stay registers. The trial block drives the
# absent slices' outputs from one register that holds zero, because a tie
# cell there would fan out through the units' ports, and a layout that keeps
# those ports cannot split a tie across them.
set_keep_registers

rename synthesize synthesize_without_stages
proc synthesize {args} {
  set_register_policy keep
  synthesize_without_stages {*}$args -stages $::env(PNR_STAGES)
}
source [file join [file dirname [info script]] synth.tcl]
