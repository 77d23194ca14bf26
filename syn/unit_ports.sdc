# CLOCK
# The same clock and port budgets as the chip constraints, given to every port
# of a unit synthesized alone, so the paths through its own ports are timed.
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# Port delays are taken from a virtual clock, because the registers beyond each
# port sit on the same chip clock tree as the unit's own. The layout aligns it to
# the clock as it reaches the unit's registers, so a port's budget starts there
# and not at the ideal edge.
create_clock -name port_clk -period $clock_period
set_clock_uncertainty 60 [get_clocks port_clk]

# BUDGETS
set input_max  600
set input_min  30
set output_max 600
set output_min -20

set data_inputs [get_ports -filter "direction == input && name != clk"]

set_input_delay  -clock port_clk -max $input_max  $data_inputs
set_input_delay  -clock port_clk -min $input_min  $data_inputs
set_output_delay -clock port_clk -max $output_max [all_outputs]
set_output_delay -clock port_clk -min $output_min [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
