# Unit layout constraints

# Define the 320 MHz clock
create_clock -name clk_i -period 3125 [get_ports clk_i]

# Budget a port from its arrival or required time in the engine
# The engine run gives, for every unit port, the earliest and latest arrival at an input
# and the earliest and latest required time at an output. An output delay is the part of
# the cycle that the engine spends after the port.
proc unit_input_budget {port max_arrival min_arrival} {
  set ports [get_ports -quiet $port]
  if {[llength $ports] == 0} {
    return
  }
  set_input_delay -clock clk_i -max $max_arrival $ports
  set_input_delay -clock clk_i -min $min_arrival $ports
}

proc unit_output_budget {port max_required min_required} {
  set ports [get_ports -quiet $port]
  if {[llength $ports] == 0} {
    return
  }
  set_output_delay -clock clk_i -max [expr {3125 - $max_required}] $ports
  set_output_delay -clock clk_i -min [expr {-$min_required}] $ports
}

# Read the budgets of the unit
source $::env(PNR_BUDGET_SDC)

# Exclude the reset input
# The asynchronous reset is an engine input that is released from a synchronizer
# outside the engine, so its timing belongs to the reset tree and not to the unit.
set_false_path -from [get_ports rst_ni]
