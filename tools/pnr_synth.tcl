# The team's synthesis script, with the inner stages that guide eqcheck
# written to PNR_STAGES and the word-level reference of the netlist's own
# registers to PNR_WORDS. The stages leave the netlist as it is.
#
# The reference from gatesyn ref cannot pair the reset synchronizer's flops,
# so eqcheck stops on its control rule. The words reference names every
# flip-flop of the netlist, which lets eqcheck pair the registers one to one
# with the control rule on. It needs the register policy keep and undefined
# values fixed at read time.
rename read_rtl read_rtl_as_given
proc read_rtl {args} {
  read_rtl_as_given -undefined fixed {*}$args
}

rename synthesize synthesize_without_stages
proc synthesize {args} {
  set_register_policy keep
  synthesize_without_stages {*}$args -stages $::env(PNR_STAGES) -words $::env(PNR_WORDS)
}
source [file join [file dirname [info script]] synth.tcl]
