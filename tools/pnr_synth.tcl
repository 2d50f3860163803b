# The team's synthesis script, with the inner stages that guide eqcheck
# written to PNR_STAGES. The stages leave the netlist as it is.
rename synthesize synthesize_without_stages
proc synthesize {args} {
  synthesize_without_stages {*}$args -stages $::env(PNR_STAGES)
}
source [file join [file dirname [info script]] synth.tcl]
