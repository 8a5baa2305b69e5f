# Flat unit budgets

# Budget every port with a fifth of the cycle
# This checks the flow on a unit before an engine run exists. It hides the paths that
# cross units, so its results are not those of the unit in the engine. The minimums
# follow the engine constraints. An input, the reset among them, arrives no earlier
# than the fast-corner clock to output of a neighbouring flop (32 ps), and an output
# holds for the largest fast-corner hold time of a neighbouring flop (35 ps).
set flat_ports {}
foreach port [get_ports *] {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  if {$name ne "clk_i" && [lsearch -exact $flat_ports $name] < 0} {
    lappend flat_ports $name
  }
}
foreach name $flat_ports {
  if {[get_property [lindex [get_ports $name] 0] direction] eq "input"} {
    unit_input_budget $name 625 32
  } else {
    unit_output_budget $name 2500 35
  }
}
