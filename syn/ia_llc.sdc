# CLOCK
# Times are in ps, the unit of the ASAP7 standard cell libraries.
set clock_period 2778
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORT BUDGETS
# Every port outside the clock and the reset is given a quarter of the period
# for logic beyond the block boundary. The minimum delays model a neighbour that
# launches from a flop 30 ps after the edge and captures with a 30 ps hold.
set port_max_delay [expr {0.25 * $clock_period}]
set input_min_delay 30
set output_min_delay -30

# rst_ni gets no input delay, so no path from it is timed. It reaches only the
# asynchronous clear pins of the reset synchronizer, and ports are timed to
# data pins alone because reset nets are unbuffered before placement.
set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk_i rst_ni}]]

set_input_delay -max $port_max_delay -clock clk_i $data_inputs
set_input_delay -min $input_min_delay -clock clk_i $data_inputs
set_output_delay -max $port_max_delay -clock clk_i [all_outputs]
set_output_delay -min $output_min_delay -clock clk_i [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
