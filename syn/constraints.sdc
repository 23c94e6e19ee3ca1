# bihamr-DDNP timing constraints

# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clock_period 1667

# Clock
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Clock margin
# Setup checks keep 25 ps and hold checks 10 ps of margin for clock jitter and for skew that
# neither the ideal clock of synthesis nor the clock tree of layout accounts for.
set_clock_uncertainty -setup 25 [get_clocks clk_i]
set_clock_uncertainty -hold 10 [get_clocks clk_i]

# Port budgets
# The neighbours are taken to launch and capture every port in a flop of their own, with some
# logic and a wire between that flop and our pin. They get 30% of the period on each side, so
# that a register-to-register path through one of our ports still has 70% of the period inside
# the block. The minimum values are for the hold checks after clock tree synthesis. An input
# changes no earlier than 5% of the period after the edge (the neighbour's fastest flop and
# wire), and an output must hold for 5% of the period after the edge (the neighbour's hold time
# and the skew between the two clock trees).
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.05 * $clock_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk_i -max $input_max $data_inputs
set_input_delay -clock clk_i -min $input_min $data_inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

# Port drive and load
# Each neighbour sends its outputs through the port buffer that layout places, the platform's
# BUFx2_ASAP7_75t_R, so that cell drives every data input here. The cell is named without its
# library, so that it resolves in the library of each corner, also in the timing views of a part.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# An output drives a neighbour's input pin and the route to it. The platform's 3.898 fF stands for
# a pin and a short wire. A unit laid out here is up to about 120 um on a side, so 100 um of signal
# wire at the platform's 0.173 fF/um is added for the route between units. The driver of an input
# carries the same route.
set pin_load 3.898
set route_load [expr {100 * 0.173}]
set_load [expr {$pin_load + $route_load}] [all_outputs]
set_load $route_load $data_inputs

# Asynchronous reset
# In the whole design rst_ni reaches only the clear pins of the reset synchronizer, whose two
# flops take the metastable release, so no recovery or removal check from the port means
# anything. A unit laid out alone gets the synchronized reset on rst_ni, and there the port
# stays timed like any other input. The design name is a plain string in OpenROAD and an object
# in synthesis.
set design_name [current_design]
catch {set design_name [get_name $design_name]}
if {$design_name eq "bhr_ddnp"} {
  set_false_path -from [get_ports rst_ni]
}
