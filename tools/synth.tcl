# Synthesis of one block at the slow corner, with its reports
# words: TOP OUTDIR SDC SOURCES_LIST LIBS_LIST [stages]

lassign $argv top outdir sdc sources_list libs_list stages

proc read_lines {file} {
  set handle [open $file r]
  set lines [split [string trim [read $handle]] "\n"]
  close $handle
  return $lines
}

# Use the threads the caller allows
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}

# Read the cells, macros last
foreach lib [read_lines $libs_list] {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Name the reset and keep register polarity for the equivalence check
set_reset_inputs rst_n
set_design_rules -same_polarity

# Aim at 0.88 of the period. The static path report, with wires taken from the
# area, runs up to about 300 ps behind the layout estimate on long adders, and
# building to the full period leaves ripple carries that the report fails.
set_layout_estimate -figures {aim 0.88}

# Read the design and its constraints
read_rtl -top $top {*}[read_lines $sources_list]
link_design $top
read_sdc $sdc

# Build, keeping the inner stages when the netlist is to be proved
puts "synth: building $top"
if {$stages eq "stages"} {
  synthesize -stages $outdir/stages
} else {
  synthesize
}
write_netlist $outdir/$top.v

# Write the reports
puts "synth: reports in $outdir"
report_results > $outdir/results.txt
report_cell_usage -flat > $outdir/cells.txt
report_memories > $outdir/memories.txt
report_estimate -path_count 4 > $outdir/estimate.txt
report_checks -path_count 20 -format end -as_given > $outdir/endpoints.txt
report_checks -path_count 5 -as_given > $outdir/paths.txt
report_worst_slack -max -as_given > $outdir/worst_slack.txt
report_tns -max -as_given > $outdir/tns.txt
