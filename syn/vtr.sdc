# CLOCK
# Times are in picoseconds and loads in femtofarads, as in the ASAP7 libraries.
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# BUDGETS
# Every partner registers its side of each interface, so a port keeps a fifth of
# the cycle for the wiring outside the block.
set input_max  600
set input_min  30
set output_max 600
set output_min -20

# Input groups
set axil_in  [get_ports -filter "direction == input" s_axil_*]
set axi_in   [get_ports -filter "direction == input" m_axi_*]
set rx_in    [get_ports -filter "direction == input" s_axis_rx_*]
set tx_in    [get_ports -filter "direction == input" m_axis_tx_*]

# Output groups
set axil_out [get_ports -filter "direction == output" s_axil_*]
set axi_out  [get_ports -filter "direction == output" m_axi_*]
set rx_out   [get_ports -filter "direction == output" s_axis_rx_*]
set tx_out   [get_ports -filter "direction == output" m_axis_tx_*]

# REGISTER PORT
set_input_delay  -clock clk -max $input_max  $axil_in
set_input_delay  -clock clk -min $input_min  $axil_in
set_output_delay -clock clk -max $output_max $axil_out
set_output_delay -clock clk -min $output_min $axil_out

# HOST PORT
set_input_delay  -clock clk -max $input_max  $axi_in
set_input_delay  -clock clk -min $input_min  $axi_in
set_output_delay -clock clk -max $output_max $axi_out
set_output_delay -clock clk -min $output_min $axi_out

# RECEIVE STREAM
set_input_delay  -clock clk -max $input_max  $rx_in
set_input_delay  -clock clk -min $input_min  $rx_in
set_output_delay -clock clk -max $output_max $rx_out
set_output_delay -clock clk -min $output_min $rx_out

# TRANSMIT STREAM
set_input_delay  -clock clk -max $input_max  $tx_in
set_input_delay  -clock clk -min $input_min  $tx_in
set_output_delay -clock clk -max $output_max $tx_out
set_output_delay -clock clk -min $output_min $tx_out

# RESET
# The reset is synchronous, so it is timed as an ordinary data input at every
# stage. It comes straight from a synchronizer flop beside the block and takes a
# tenth of the cycle, which leaves room for its fan-out tree once the resizer has
# buffered it after placement.
set_input_delay -clock clk -max 300 [get_ports rst]
set_input_delay -clock clk -min $input_min [get_ports rst]

# DRIVE AND LOAD
set data_inputs [concat $axil_in $axi_in $rx_in $tx_in [get_ports rst]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
