# CLOCK
# The same clock and port budgets as the chip constraints, given to every port
# of a unit synthesized alone, so the paths through its own ports are timed.
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# BUDGETS
set input_max  600
set input_min  30
set output_max 600
set output_min -20

set data_inputs [get_ports -filter "direction == input && name != clk"]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
