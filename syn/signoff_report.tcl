# Sign-off figures of a routed unit

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]

# Time setup and hold at both corners
proc worst_slack {path_delay scene} {
  set paths [find_timing_paths -path_delay $path_delay -scenes $scene -group_path_count 1]
  if { [llength $paths] == 0 } {
    return "none"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}
foreach scene {WC BC} {
  puts $signoff "setup_slack $scene [worst_slack max $scene]"
  puts $signoff "hold_slack $scene [worst_slack min $scene]"
}

# Count signal nets that have pins to join and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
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
set block [ord::get_db_block]
set die [$block getDieArea]
puts $signoff [format "die_um %.2f %.2f" \
  [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]
close $signoff
puts "Sign-off figures in $signoff_file"
