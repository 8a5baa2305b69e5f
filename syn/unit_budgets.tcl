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

# Write the figures of one unit instance at one corner
# A line gives a port, its direction and its latest (max) or earliest (min) figure,
# or a dash when no timed path reaches it.
proc write_unit_figures {unit delay out_dir} {
  set budget [dict create]
  set ports {}
  set index [expr {$delay eq "max" ? 0 : 1}]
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
          fold $port $index [pin_arrival $driver $delay] $delay
        }
      }
      continue
    }

    # Take an output from its loads outside the unit
    set keep [expr {$delay eq "max" ? "min" : "max"}]
    foreach load [joined_pins $pin $unit outside] {
      if {[$load is_load]} {
        fold $port $index [pin_required $load $delay] $keep
      }
    }
  }

  set name [lindex [split $unit /] end]
  set file [open [file join $out_dir $name.txt] w]
  puts $file "unit $unit"
  foreach entry [lsort -index 0 $ports] {
    lassign $entry port direction
    set key [list $port $index]
    puts $file [list $port $direction [expr {[dict exists $budget $key] ? [dict get $budget $key] : "-"}]]
  }
  close $file
  puts "unit-budgets: wrote the $delay figures of $name ([llength $ports] ports)"
}

# Write the budget fragment of one unit instance from its figures of both corners
# The latest arrival and the earliest setup requirement come from the slow corner,
# and the earliest arrival and the latest hold requirement from the fast corner.
proc write_unit_budget {name max_dir min_dir out_dir} {
  foreach delay {max min} dir [list $max_dir $min_dir] {
    set path [file join $dir $name.txt]
    if {![file exists $path]} {
      error "no $delay figures of $name in $dir"
    }
    set input [open $path]
    set lines [split [string trim [read $input]] "\n"]
    close $input
    set unit($delay) [lindex [lindex $lines 0] 1]
    set figures($delay) [dict create]
    foreach line [lrange $lines 1 end] {
      lassign $line port direction value
      dict set figures($delay) $port [list $direction $value]
    }
  }
  if {[lsort [dict keys $figures(max)]] ne [lsort [dict keys $figures(min)]]} {
    error "the ports of $name differ between the corners"
  }

  set file [open [file join $out_dir $name.sdc] w]
  puts $file "# Budgets of $unit(max) from the engine netlist, max at SS and min at FF, written by\
    syn/unit_budgets.tcl"
  foreach port [lsort [dict keys $figures(max)]] {
    lassign [dict get $figures(max) $port] direction late
    set early [lindex [dict get $figures(min) $port] 1]
    if {$late eq "-" || $early eq "-"} {
      puts $file "# $port ($direction): no timed path in the engine"
    } elseif {$direction eq "input"} {
      puts $file "unit_input_budget $port $late $early"
    } else {
      puts $file "unit_output_budget $port $late $early"
    }
  }
  close $file
  puts "unit-budgets: wrote $name.sdc ([dict size $figures(max)] ports)"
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
