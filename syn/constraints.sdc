# Unit timing constraints

# Define the 320 MHz clock
# ASAP7 libraries use picoseconds. The clock stays ideal because no clock tree exists
# before placement.
set period 3125
create_clock -name clk_i -period $period [get_ports clk_i]

# Flop figures of the neighbours
# A neighbour launches from and captures in the flops that the synthesis maps to
# (DFFHQNx1 and DFFASRHQNx1). The minimum delays take the fast-corner library (FF)
# figures that are worst for hold. Its earliest clock to QN is 32 ps (DFFHQNx1 at
# the smallest clock slew and load of the table), and its largest D hold is 35 ps
# (DFFASRHQNx1, 34.6 ps at the largest clock slew). The same minimum delays are used
# at the slow corner. There an input minimum is early, but a flop holds for up to
# 74 ps, so the output minimum is not the worst case.
set neighbour_clock_to_output 32
set neighbour_hold 35

# Budget the inputs
# A unit input is taken to leave its driving flop or a short cone in the neighbouring
# unit 625 ps (a fifth of the cycle) after the clock edge at the latest, and straight
# from a flop at the earliest. The reset (rst_ni) takes the same budgets, because it
# is released synchronously to clk_i by a reset synchronizer outside the block, and
# it is checked for recovery and removal. Its net is unbuffered before placement and
# its port is driven ideally, so these checks compare the budgets with the recovery
# and removal times of the flops alone.
set unit_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_i -max 625 $unit_inputs
set_input_delay -clock clk_i -min $neighbour_clock_to_output $unit_inputs

# Budget the outputs
# The receiving unit keeps 625 ps (a fifth of the cycle) for its own logic and setup,
# and an output must hold until the hold time of a receiving flop has passed.
set_output_delay -clock clk_i -max 625 [all_outputs]
set_output_delay -clock clk_i -min [expr {-$neighbour_hold}] [all_outputs]

