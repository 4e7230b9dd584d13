# Bollard-SSF timing constraints

# Clock, 533 MHz (ASAP7 times are in picoseconds)
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# Data ports
# The reset net is not buffered before placement, so only data pins are
# timed here and the reset tree is left to the layout flow.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max 500 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# Port loads
set_load 2 [all_outputs]
