# Synthesis timing report

# Name the unit that holds an instance or pin
proc name_unit {name} {
  if {[regexp {^\\?(u_[a-z0-9]+)[./]} $name -> unit]} {
    return $unit
  }
  return top
}

proc pin_unit {pin} {
  if {[$pin is_top_level_port]} {
    return port
  }
  return [name_unit [get_full_name $pin]]
}

# Describe a path as slack, levels, start unit, start and end
proc path_row {path_end clock_sources} {
  set pins [lreverse [[$path_end path] pins]]

  # Drop the ideal clock port in front of a register startpoint
  if {[lsearch -exact $clock_sources [get_full_name [lindex $pins 0]]] >= 0} {
    set pins [lrange $pins 1 end]
  }
  set start [lindex $pins 0]
  set end [lindex $pins end]
  set levels [expr {([llength $pins] - 1) / 2}]
  return [list [format_ps [$path_end slack]] $levels [pin_unit $start] \
            [get_full_name $start] [get_full_name $end]]
}

proc write_rows {out rows} {
  foreach row [lsort -integer -index 0 $rows] {
    lassign $row slack levels start_unit start end
    puts $out [format "  slack %6d  levels %3d  from %s (%s)" $slack $levels $start $start_unit]
    puts $out [format "  %26s to %s" "" $end]
  }
}

proc format_ps {seconds} {
  return [format %.0f [expr {$seconds * 1e12}]]
}

proc write_synth_report {file path_count} {
  # Check data pins only, because resets stay unbuffered until placement
  set ::sta_recovery_removal_checks_enabled 0

  set out [open $file w]
  set clock [lindex [all_clocks] 0]
  puts $out "Synthesis report for [current_design], ASAP7 slow corner (WC)"
  puts $out "Clock [get_name $clock], period [format %.0f [get_property $clock period]] ps"
  puts $out ""

  # Count cells and macros
  set cell_count 0
  set macro_count [dict create]
  set macro_units [dict create]
  foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
      continue
    }
    incr cell_count
    set master [get_property [get_lib_cells -of_objects $cell] name]
    if {[string match fake* $master]} {
      dict incr macro_count $master
      dict lappend macro_units $master [name_unit [get_full_name $cell]]
    }
  }
  set macro_total 0
  foreach master [dict keys $macro_count] {
    incr macro_total [dict get $macro_count $master]
  }
  puts $out "Cells: $cell_count (standard cells and macros), of which $macro_total macros"
  puts $out ""

  # Count cells and registers by unit
  set unit_cells [dict create]
  set unit_registers [dict create]
  foreach cell [get_cells -hierarchical *] {
    if {![get_property $cell is_hierarchical]} {
      dict incr unit_cells [name_unit [get_full_name $cell]]
    }
  }
  foreach cell [all_registers -cells] {
    if {![string match fake* [get_property [get_lib_cells -of_objects $cell] name]]} {
      dict incr unit_registers [name_unit [get_full_name $cell]]
    }
  }
  puts $out "Cells by unit"
  puts $out [format "  %-10s %9s %10s" unit cells registers]
  foreach unit [lsort [dict keys $unit_cells]] {
    set registers 0
    if {[dict exists $unit_registers $unit]} {
      set registers [dict get $unit_registers $unit]
    }
    puts $out [format "  %-10s %9d %10d" $unit [dict get $unit_cells $unit] $registers]
  }
  puts $out ""
  puts $out "Macros"
  puts $out [format "  %-22s %6s  %s" macro count units]
  foreach master [lsort [dict keys $macro_count]] {
    set per_unit {}
    foreach unit [lsort -unique [dict get $macro_units $master]] {
      lappend per_unit "$unit [llength [lsearch -all [dict get $macro_units $master] $unit]]"
    }
    puts $out [format "  %-22s %6d  %s" $master [dict get $macro_count $master] [join $per_unit ", "]]
  }
  puts $out ""

  # Summarize setup slack
  set worst [worst_slack -max]
  set failing [sta::endpoint_violation_count max]
  puts $out "Worst setup slack: [format %.0f $worst] ps"
  puts $out "Total negative slack: [format %.0f [total_negative_slack -max]] ps"
  puts $out "Failing endpoints: $failing"
  puts $out ""

  set clock_sources {}
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }

  # Group failing endpoints by unit, keeping the worst five of each
  if {$failing > 0} {
    set unit_ends [dict create]
    set unit_rows [dict create]
    foreach path_end [find_timing_paths -path_delay max -group_path_count [expr {min($failing, 50000)}] \
                        -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
      set unit [pin_unit [[$path_end path] pin]]
      dict incr unit_ends $unit
      if {[dict get $unit_ends $unit] <= 5} {
        dict lappend unit_rows $unit [path_row $path_end $clock_sources]
      }
    }
    if {$failing > 50000} {
      puts $out "Failing endpoints by unit (the worst 50000 only)"
    } else {
      puts $out "Failing endpoints by unit"
    }
    puts $out [format "  %-10s %9s %11s" unit endpoints "worst (ps)"]
    foreach unit [lsort [dict keys $unit_ends]] {
      set worst_row [lindex [lsort -integer -index 0 [dict get $unit_rows $unit]] 0]
      puts $out [format "  %-10s %9d %11d" $unit [dict get $unit_ends $unit] [lindex $worst_row 0]]
    }
    puts $out ""
    puts $out "Worst failing paths of each unit, by unit of the endpoint (slack in ps)"
    foreach unit [lsort [dict keys $unit_rows]] {
      puts $out ""
      puts $out "$unit"
      write_rows $out [dict get $unit_rows $unit]
    }
    puts $out ""
  }

  # List the worst paths, one per endpoint, grouped by the unit of the endpoint
  set rows [dict create]
  foreach path_end [find_timing_paths -path_delay max -group_path_count $path_count \
                      -endpoint_path_count 1 -sort_by_slack] {
    dict lappend rows [pin_unit [[$path_end path] pin]] [path_row $path_end $clock_sources]
  }
  puts $out "The $path_count worst setup paths by unit of the endpoint (slack in ps)"
  foreach unit [lsort [dict keys $rows]] {
    puts $out ""
    puts $out "$unit"
    write_rows $out [dict get $rows $unit]
  }
  close $out

  # Keep the full paths beside the summary
  set detail [file rootname $file]_paths.txt
  report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 0 > $detail
}
