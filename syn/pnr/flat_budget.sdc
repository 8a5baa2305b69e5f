# Flat unit budgets

# Budget every port with a fifth of the cycle
# This checks the flow on a unit before an engine run exists. It hides the paths that
# cross units, so its results are not those of the unit in the engine.
set unit_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_i -reference_pin $::clock_reference -max 625 $unit_inputs
set_input_delay -clock clk_i -reference_pin $::clock_reference -min 0 $unit_inputs
set_output_delay -clock clk_i -reference_pin $::clock_reference -max 625 [all_outputs]
set_output_delay -clock clk_i -reference_pin $::clock_reference -min 0 [all_outputs]
