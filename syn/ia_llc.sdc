# CLOCK
# Times are in ps, the unit of the ASAP7 standard cell libraries.
set clock_period 2778
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORT REFERENCE
# In the chip a neighbour block sits on the same balanced tree as this one, so
# its flops see about the same insertion delay at every corner. The port
# delays therefore count from the arrival of clk_i at one flop of the block,
# the second stage of the reset synchronizer, and follow the tree as it is
# built, at WC and at BC alike. A virtual clock with a fixed latency cannot do
# that: after the tree is built one figure is too early at one corner and too
# late at the other, which showed as output hold misses at both corners.
# Before the tree is built the clock is ideal, so the reference flop sees the
# edge as every other flop does, and the budgets below count from it.
# Register-to-register paths are timed on clk_i alone and are not eased.
#
# Synthesis reads the reference as the clock at that flop, which is the same
# budget. A unit synthesized alone has no such flop, and its ports go on a
# virtual clock, which synthesis counts from the edge at the registers. In
# the layout the flop must be found, so a missing reference stops the run.
set port_reference_name {u_rst_sync.sync_q\[1\]*/CLK}
set port_reference [get_pins -quiet $port_reference_name]
if {[llength $port_reference] == 1} {
  set port_clock [list -clock clk_i -reference_pin $port_reference]
} elseif {[llength [info commands clock_tree_synthesis]] > 0} {
  error "port reference pin $port_reference_name not found"
} else {
  create_clock -name clk_io -period $clock_period
  set port_clock [list -clock clk_io]
}

# PORT BUDGETS
# Every port but the clock is given a quarter of the period for logic beyond
# the block boundary. The minimum delays model a neighbour that launches from
# a flop 30 ps after the edge and captures with a 30 ps hold.
set port_max_delay [expr {0.25 * $clock_period}]
set input_min_delay 30
set output_min_delay -30

set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk_i rst_ni}]]

set_input_delay -max $port_max_delay {*}$port_clock $data_inputs
set_input_delay -min $input_min_delay {*}$port_clock $data_inputs

set_output_delay -max $port_max_delay {*}$port_clock [all_outputs]
set_output_delay -min $output_min_delay {*}$port_clock [all_outputs]

# RESET INPUT
# rst_ni carries the same budgets as the other ports, but no path from it is
# timed. It reaches only the asynchronous clear pins of the reset
# synchronizer, whose release is asynchronous by design: the first stage may
# go metastable and the second hands a clean release to the block.
set_input_delay -max $port_max_delay {*}$port_clock [get_ports rst_ni]
set_input_delay -min $input_min_delay {*}$port_clock [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# PORT LOADS
# Outputs get the slew limit of the standard cell libraries. Without one the
# repairs left long wires to output pins at over twice that slew.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
set_max_transition 320 [all_outputs]
