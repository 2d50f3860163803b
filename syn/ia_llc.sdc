# CLOCK
# Times are in ps, the unit of the ASAP7 standard cell libraries.
set clock_period 2778
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# IO CLOCK
# Port delays are timed against a virtual clock that arrives as late as the
# block's own clock tree. Once the tree is built, clk_i is propagated and
# reaches the sinks of the trial layout 785 to 1,064 ps after the edge.
# Against an ideal clock every input then looks that much early at its
# capturing flop, which the router answers with hold buffers, and every
# output that much late. In the chip a neighbour sits on the same balanced
# tree and sees about the same insertion delay, so the virtual clock carries
# it as source latency, which survives the tree build. clk_i carries the same
# figure as ideal network latency until then, so the port budgets of
# synthesis and placement do not move. Register-to-register paths see clk_i
# alone and are not eased. io_clock_latency is the middle of the trial
# layout's range and should follow the mean insertion delay of a later
# layout. The earlier 640 um die had a shallower tree (245 to 980 ps), and
# its figure of 610 ps left inputs short of hold by up to 403 ps at the far
# sinks of the 760 um die.
set io_clock_latency 925
create_clock -name clk_io -period $clock_period
set_clock_latency -source $io_clock_latency [get_clocks clk_io]
set_clock_latency $io_clock_latency [get_clocks clk_i]

# PORT BUDGETS
# Every port but the clock is given a quarter of the period for logic beyond
# the block boundary. The minimum delays model a neighbour that
# launches from a flop 30 ps after the edge and captures with a 30 ps hold.
set port_max_delay [expr {0.25 * $clock_period}]
set input_min_delay 30
set output_min_delay -30

set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk_i rst_ni}]]

set_input_delay -max $port_max_delay -clock clk_io $data_inputs
set_input_delay -min $input_min_delay -clock clk_io $data_inputs

set_output_delay -max $port_max_delay -clock clk_io [all_outputs]
set_output_delay -min $output_min_delay -clock clk_io [all_outputs]

# RESET INPUT
# rst_ni carries the same budgets as the other ports, but no path from it is
# timed. It reaches only the asynchronous clear pins of the reset
# synchronizer, whose release is asynchronous by design: the first stage may
# go metastable and the second hands a clean release to the block.
set_input_delay -max $port_max_delay -clock clk_io [get_ports rst_ni]
set_input_delay -min $input_min_delay -clock clk_io [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
