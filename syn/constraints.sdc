# Unit timing constraints

# Define the 320 MHz clock
# ASAP7 libraries use picoseconds. The clock stays ideal because no clock tree exists
# before placement.
create_clock -name clk_i -period 3125 [get_ports clk_i]

# Budget the inputs
# A unit input is taken to leave its driving flop or a short cone in the neighbouring
# unit 625 ps (a fifth of the cycle) after the clock edge.
set unit_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_i 625 $unit_inputs

# Budget the outputs
# The receiving unit keeps 625 ps (a fifth of the cycle) for its own logic and setup.
set_output_delay -clock clk_i 625 [all_outputs]

# Exclude the reset net
# The asynchronous reset is unbuffered before placement, so only data pins are timed.
set_false_path -from [get_ports rst_ni]
