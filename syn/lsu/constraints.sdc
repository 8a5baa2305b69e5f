# Load-store unit timing constraints

# Define the 320 MHz clock
# ASAP7 libraries use picoseconds. The clock stays ideal because no clock tree exists
# before placement.
set period 3125
create_clock -name clk_i -period $period [get_ports clk_i]

# Flop figures of the core and the cache
# They launch from and capture in the flops that the synthesis maps to (DFFHQNx1 and
# DFFASRHQNx1). The minimum delays take the fast-corner library (FF) figures that are
# worst for hold. Its earliest clock to QN is 32 ps (DFFHQNx1 at the smallest clock
# slew and load of the table), and its largest D hold is 35 ps (DFFASRHQNx1, 34.6 ps
# at the largest clock slew). The same minimum delays are used at the slow corner.
# There an input minimum is early, but a flop holds for up to 74 ps, so the output
# minimum is not the worst case.
set neighbour_clock_to_output 32
set neighbour_hold 35

# Budget the core and cache inputs
# The core and the cache drive the LSU from flops or short cones, so an input is
# taken to arrive at 30 % of the cycle at the latest, and straight from a flop at the
# earliest. The reset (rst_ni) takes the same budgets, because it is released
# synchronously to clk_i by a reset synchronizer outside the block, and it is checked
# for recovery and removal. Its net is unbuffered before placement and its port is
# driven ideally, so these checks compare the budgets with the recovery and removal
# times of the flops alone.
set lsu_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_i -max [expr {0.3 * $period}] $lsu_inputs
set_input_delay -clock clk_i -min $neighbour_clock_to_output $lsu_inputs

# Budget the cache responses as late inputs
# The read and write answers come out of the cache's tag compare and way select in
# the response cycle, and the read data out of its data array, so they arrive at half
# the cycle. The load result of W is formatted after them. They keep the minimum of
# a flop output, because the cache starts its answers from flops.
set_input_delay -clock clk_i -max [expr {0.5 * $period}] [get_ports {dc_read_i* dc_write_i*}]

# Budget the outputs
# The core and the cache keep 30 % of the cycle after an output for their own logic
# and setup, so an output must leave by 70 % of the cycle. It must hold until the hold
# time of a receiving flop has passed.
set_output_delay -clock clk_i -max [expr {0.3 * $period}] [all_outputs]
set_output_delay -clock clk_i -min [expr {-$neighbour_hold}] [all_outputs]

# Budget the cache read request as an early output
# The read request is registered at the end of A, and the cache starts the tag and
# data reads of M from it, so it must leave by 30 % of the cycle.
set_output_delay -clock clk_i -max [expr {0.7 * $period}] [get_ports {dc_read_o*}]

