# Sign-off figures of a routed unit

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]

# Find the worst path of one kind at one corner
proc worst_path {path_delay scene args} {
  set paths [find_timing_paths {*}$args -path_delay $path_delay -scenes $scene \
    -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    return ""
  }
  return [lindex $paths 0]
}

proc path_slack {path} {
  if { $path eq "" } {
    return "none"
  }
  return [format "%.1f" [get_property $path slack]]
}

# Give a path's slack, ends and the number of cells between its ends
proc describe_path {path} {
  if { $path eq "" } {
    return "none"
  }
  set cells {}
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] } {
      lappend cells [get_name [get_cells -of_objects $pin]]
    }
  }
  set cells [lsort -unique $cells]
  foreach end [list [get_property $path startpoint] [get_property $path endpoint]] {
    if { ![get_property $end is_port] } {
      set cells [lsearch -all -inline -not -exact $cells [get_name [get_cells -of_objects $end]]]
    }
  }
  return [format "%s %s %s %d" [path_slack $path] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]] [llength $cells]]
}

# Time setup and hold at both corners
foreach scene {WC BC} {
  puts $signoff "setup_slack $scene [path_slack [worst_path max $scene]]"
  puts $signoff "hold_slack $scene [path_slack [worst_path min $scene]]"
}

# Time the port paths apart, setup at the slow corner and hold at the fast one
set data_inputs [all_inputs -no_clocks]
foreach {check path_delay scene} {setup max WC hold min BC} {
  puts $signoff "input_$check $scene [describe_path [worst_path $path_delay $scene -from $data_inputs]]"
  puts $signoff "output_$check $scene [describe_path [worst_path $path_delay $scene -to [all_outputs]]]"
}

# Count the buffers that hold repair inserted
set block [ord::get_db_block]
set hold_buffers 0
foreach inst [$block getInsts] {
  if { [regexp {^hold\d+$} [$inst getName]] } {
    incr hold_buffers
  }
}
puts $signoff "hold_buffers $hold_buffers"

# Count signal nets that have pins to join and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $signoff "unrouted_nets $unrouted"

# Record the floorplan
set die [$block getDieArea]
puts $signoff [format "die_um %.2f %.2f" \
  [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]
close $signoff
puts "Sign-off figures in $signoff_file"
