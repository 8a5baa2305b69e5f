# Load-store unit timing constraints

# Define the 320 MHz clock
# ASAP7 libraries use picoseconds. The clock stays ideal because no clock tree exists
# before placement.
set period 3125
create_clock -name clk_i -period $period [get_ports clk_i]

# Budget the core and cache inputs
# The core and the cache drive the LSU from flops or short cones, so an input is
# taken to arrive at 30 % of the cycle.
set lsu_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_i [expr {0.3 * $period}] $lsu_inputs

# Budget the cache responses as late inputs
# The read and write answers come out of the cache's tag compare and way select in
# the response cycle, and the read data out of its data array, so they arrive at half
# the cycle. The load result of W is formatted after them.
set_input_delay -clock clk_i [expr {0.5 * $period}] [get_ports {dc_read_i* dc_write_i*}]

# Budget the outputs
# The core and the cache keep 30 % of the cycle after an output for their own logic
# and setup, so an output must leave by 70 % of the cycle.
set_output_delay -clock clk_i [expr {0.3 * $period}] [all_outputs]

# Budget the cache read request as an early output
# The read request is registered at the end of A, and the cache starts the tag and
# data reads of M from it, so it must leave by 30 % of the cycle.
set_output_delay -clock clk_i [expr {0.7 * $period}] [get_ports {dc_read_o*}]

# Exclude the reset net
# The asynchronous reset is unbuffered before placement, so only data pins are timed.
set_false_path -from [get_ports rst_ni]
