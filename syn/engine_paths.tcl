# Engine path report

# Name the unit of a pin from its instance path
proc unit_of {pin_name} {
  set parts [split $pin_name /]
  if {[llength $parts] <= 2} {
    return top
  }
  return [join [lrange $parts 0 end-2] /]
}

# Name a register without its bit index
proc register_base {name} {
  regsub {/[^/]*$} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  while {[regsub {\\?\[[0-9]+\\?\]$} $name {} name]} {}
  regsub -all {gen_column\\?\[[0-9]+\\?\]} $name {gen_column} name
  regsub -all {\\} $name {} name
  return $name
}

# Print one path end as a summary line
proc path_line {label path_ends} {
  if {[llength $path_ends] == 0} {
    puts "$label: none"
    return
  }
  set path_end [lindex $path_ends 0]
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set arrival [get_property [lindex [get_property $path_end points] end] arrival]
  puts [format "%s: slack %.0f ps, arrival %.0f ps, from %s to %s" $label $slack $arrival \
    $start $end]
}

# List the units a path passes through in order
proc path_units {path_end} {
  set units {}
  foreach point [get_property $path_end points] {
    set unit [unit_of [get_full_name [get_property $point pin]]]
    if {[llength $units] == 0 || [lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return [join $units " > "]
}

proc engine_paths {out period} {
  set clock_pins [all_registers -clock_pins]
  set data_pins [all_registers -data_pins]

  # Overall figures
  path_line worst [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
  path_line reg2reg [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \
    -from $clock_pins -to $data_pins]
  path_line in2reg [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \
    -from [all_inputs] -to $data_pins]
  path_line reg2out [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \
    -from $clock_pins -to [all_outputs]]
  path_line in2out [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \
    -from [all_inputs] -to [all_outputs]]
  puts "tns: [format %.0f [total_negative_slack -max]] ps"

  # Ten worst register paths with distinct start and end registers
  set path_ends [find_timing_paths -path_delay max -group_path_count 5000 \
    -endpoint_path_count 1 -sort_by_slack -from $clock_pins -to $data_pins]
  set seen [dict create]
  set pairs [dict create]
  set violating 0
  set listed 0
  set detailed {}
  foreach path_end $path_ends {
    set slack [get_property $path_end slack]
    if {$slack < 0} {
      incr violating
    }
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set pair "[unit_of $start] -> [unit_of $end]"
    if {![dict exists $pairs $pair]} {
      dict set pairs $pair $slack
    }
    set key "[register_base $start] [register_base $end]"
    if {$listed >= 10 || [dict exists $seen $key]} {
      continue
    }
    dict set seen $key 1
    incr listed
    set arrival [get_property [lindex [get_property $path_end points] end] arrival]
    puts [format "path %d: slack %.0f ps, arrival %.0f ps, %s to %s, through %s" $listed \
      $slack $arrival [register_base $start] [register_base $end] [path_units $path_end]]
    lappend detailed [list $listed $start $end]
  }
  puts "violating: $violating of [llength $path_ends] register endpoints listed"

  # Full reports of the listed paths
  # A new search frees the path ends above, so these run last.
  foreach entry $detailed {
    lassign $entry number start end
    report_checks -path_delay max -digits 1 -fields {fanout} -from [get_pins $start] \
      -to [get_pins $end] > $out/path_$number.txt
  }

  # Worst slack per pair of start and end unit
  foreach pair [dict keys $pairs] {
    puts [format "units: slack %.0f ps, %s" [dict get $pairs $pair] $pair]
  }
}
