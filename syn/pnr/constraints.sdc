# Unit layout constraints

# Define the 320 MHz clock
create_clock -name clk_i -period 3125 [get_ports clk_i]

# Reference the budgets to the clock at a flop of the unit
# The engine's clock tree is taken to reach every unit with the same delay, so a port
# budget starts and ends at the clock edge as the unit's own flops see it. Without this
# the clock tree of the unit would count against every input hold and output setup path.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
set clock_reference [get_pins [lindex [lsort $clock_pins] 0]]

# Budget a port from its arrival or required time in the engine
# The engine run gives, for every unit port, the earliest and latest arrival at an input
# and the earliest and latest required time at an output. An output delay is the part of
# the cycle that the engine spends after the port.
set budgeted_ports {}
proc unit_input_budget {port max_arrival min_arrival} {
  set ports [get_ports -quiet $port]
  if {[llength $ports] == 0} {
    return
  }
  lappend ::budgeted_ports $port
  set reference $::clock_reference
  set_input_delay -clock clk_i -reference_pin $reference -max $max_arrival $ports
  set_input_delay -clock clk_i -reference_pin $reference -min $min_arrival $ports
}

proc unit_output_budget {port max_required min_required} {
  set ports [get_ports -quiet $port]
  if {[llength $ports] == 0} {
    return
  }
  lappend ::budgeted_ports $port
  set reference $::clock_reference
  set_output_delay -clock clk_i -reference_pin $reference -max [expr {3125 - $max_required}] \
    $ports
  set_output_delay -clock clk_i -reference_pin $reference -min [expr {-$min_required}] $ports
}

# Read the budgets of the unit
source $::env(PNR_BUDGET_SDC)

# Check that the reset is timed
# rst_ni is released synchronously to clk_i by a reset synchronizer outside the
# engine, so it is budgeted as a data input and checked for recovery and removal
# through the unit's own reset tree. Without a budget it would go untimed.
if {[llength [get_ports -quiet rst_ni]] > 0 && [lsearch -exact $budgeted_ports rst_ni] < 0} {
  error "the budgets of $::env(PNR_BUDGET_SDC) give rst_ni no input delay"
}
