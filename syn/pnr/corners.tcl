# Corner slack and routing report

# Write the worst setup, hold, recovery and removal slack of every corner
# Setup and hold paths are those of the clock's path group, and recovery and removal
# checks those of the asynchronous group, which holds the checks of the reset pins.
set report_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set report [open $report_file w]
set groups [sta::path_group_names]
set clock_group [get_full_name [get_clocks clk_i]]
foreach corner $::env(CORNERS) {
  foreach {check delay group} [list setup max $clock_group hold min $clock_group \
    recovery max asynchronous removal min asynchronous] {
    set path_ends {}
    if {[lsearch -exact $groups $group] >= 0} {
      set path_ends [find_timing_paths -path_delay $delay -path_group $group -scenes $corner \
        -group_path_count 1 -sort_by_slack]
    }
    if {[llength $path_ends] == 0} {
      puts $report "corner $corner $check: no path"
      continue
    }
    set path_end [lindex $path_ends 0]
    puts $report [format "corner %s %s: worst slack %.1f ps, from %s to %s" $corner $check \
      [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}

# Count the signal nets that have pins to join but no wire
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets: $signal_nets signal nets, $unrouted unrouted"
close $report
