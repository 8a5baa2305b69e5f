# Unit budgets from the engine netlist

# Convert a path time in seconds to whole picoseconds
proc to_ps {seconds} {
  return [format %.0f [expr {$seconds * 1e12}]]
}

# Return the latest or earliest arrival at a pin, or an empty string if none
proc pin_arrival {pin delay} {
  set arrival ""
  foreach vertex [$pin vertices] {
    if {$vertex eq "NULL"} {
      continue
    }
    set path [sta::vertex_worst_arrival_path $vertex $delay]
    if {$path eq "NULL"} {
      continue
    }
    set time [to_ps [$path arrival]]
    if {$arrival eq "" || ($delay eq "max" && $time > $arrival) ||
        ($delay eq "min" && $time < $arrival)} {
      set arrival $time
    }
  }
  return $arrival
}

# Return the tightest required time at a pin, or an empty string if none
# The required time is the arrival of the worst-slack path plus its slack.
proc pin_required {pin delay} {
  set required ""
  foreach vertex [$pin vertices] {
    if {$vertex eq "NULL"} {
      continue
    }
    set path [sta::vertex_worst_slack_path $vertex $delay]
    if {$path eq "NULL"} {
      continue
    }
    set slack [get_property $pin slack_$delay]
    if {$slack eq "" || abs($slack) > 1e20} {
      continue
    }
    if {$delay eq "max"} {
      set time [expr {round([to_ps [$path arrival]] + $slack)}]
      if {$required eq "" || $time < $required} {
        set required $time
      }
    } else {
      set time [expr {round([to_ps [$path arrival]] - $slack)}]
      if {$required eq "" || $time > $required} {
        set required $time
      }
    }
  }
  return $required
}

# List the leaf pins and engine ports joined to a unit pin, inside or outside the unit
proc joined_pins {pin unit side} {
  set pins {}
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {![$other is_leaf] && ![$other is_top_level_port]} {
      continue
    }
    set inside [string match "$unit/*" [get_full_name $other]]
    if {($side eq "outside") != $inside} {
      lappend pins $other
    }
  }
  $iterator finish
  return $pins
}

# Fold a bit into the figures of its port
proc fold {name index value keep} {
  upvar 1 budget budget
  if {$value eq ""} {
    return
  }
  set key [list $name $index]
  if {![dict exists $budget $key]} {
    dict set budget $key $value
  } elseif {($keep eq "max" && $value > [dict get $budget $key]) ||
            ($keep eq "min" && $value < [dict get $budget $key])} {
    dict set budget $key $value
  }
}

# Write the budget fragment of one unit instance
proc write_unit_budget {unit out_dir} {
  set budget [dict create]
  set ports {}
  foreach pin [get_pins $unit/*] {
    set port [get_property $pin lib_pin_name]
    regsub {\[[0-9]+\]$} $port {} port
    if {$port eq "clk_i"} {
      continue
    }
    set direction [get_property $pin direction]
    if {[lsearch -exact $ports [list $port $direction]] < 0} {
      lappend ports [list $port $direction]
    }

    # Take an input from its driver outside the unit
    if {$direction eq "input"} {
      foreach driver [joined_pins $pin $unit outside] {
        if {[$driver is_driver]} {
          fold $port 0 [pin_arrival $driver max] max
          fold $port 1 [pin_arrival $driver min] min
        }
      }
      continue
    }

    # Take an output from its loads outside the unit
    foreach load [joined_pins $pin $unit outside] {
      if {[$load is_load]} {
        fold $port 0 [pin_required $load max] min
        fold $port 1 [pin_required $load min] max
      }
    }
  }

  set name [lindex [split $unit /] end]
  set file [open [file join $out_dir $name.sdc] w]
  puts $file "# Budgets of $unit from the engine netlist, written by syn/unit_budgets.tcl"
  foreach entry [lsort -index 0 $ports] {
    lassign $entry port direction
    set late [expr {[dict exists $budget [list $port 0]] ? [dict get $budget [list $port 0]] : ""}]
    set early [expr {[dict exists $budget [list $port 1]] ? [dict get $budget [list $port 1]] : ""}]
    if {$late eq "" || $early eq ""} {
      puts $file "# $port ($direction): no timed path in the engine"
      continue
    }
    if {$direction eq "input"} {
      puts $file "unit_input_budget $port $late $early"
    } else {
      puts $file "unit_output_budget $port $late $early"
    }
  }
  close $file
  puts "unit-budgets: wrote $name.sdc ([llength $ports] ports)"
}

# List the unit instances
# Clusters are split into their units. The register unit sits at the top.
proc unit_instances {} {
  set clusters {u_rename_dispatch u_commit_recovery u_schedule}
  set units {}
  foreach cell [get_cells *] {
    set name [get_full_name $cell]
    if {[lsearch -exact $clusters $name] >= 0} {
      foreach child [get_cells $name/*] {
        if {![$child is_leaf]} {
          lappend units [get_full_name $child]
        }
      }
    } elseif {![$cell is_leaf]} {
      lappend units $name
    }
  }
  return $units
}
