# Macro orientation after macro placement

# Turn every macro back to R0, with its halo turned along. A mirrored macro
# can end with its pin edge facing the pin edge of an unmirrored one across a
# narrow channel. The pins of both then claim the same M4 tracks, the router
# falls back to via access on the pins, and the via enclosure lands within
# spacing of the supply rails that the macros run 0.024 um inside their pins.
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set orient [$inst getOrient]
  if { $orient eq "R0" } {
    continue
  }
  if { $orient ni {MY MX R180} } {
    error "macro [$inst getName] is turned $orient, which keeps no row alignment"
  }
  set flip_x [expr { $orient in {MY R180} }]
  set flip_y [expr { $orient in {MX R180} }]

  # Keep the same box
  set box [$inst getBBox]
  set x_min [$box xMin]
  set y_min [$box yMin]
  set x_max [$box xMax]
  set y_max [$box yMax]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setOrient R0
  $inst setLocation $x_min $y_min
  $inst setPlacementStatus $status

  # Mirror the halo blockages of the macro
  foreach blockage [$block getBlockages] {
    if { [$blockage getInstance] ne $inst } {
      continue
    }
    set halo [$blockage getBBox]
    set left [expr { $x_min - [$halo xMin] }]
    set right [expr { [$halo xMax] - $x_max }]
    set below [expr { $y_min - [$halo yMin] }]
    set above [expr { [$halo yMax] - $y_max }]
    if { $flip_x } {
      lassign [list $right $left] left right
    }
    if { $flip_y } {
      lassign [list $above $below] below above
    }
    set soft [$blockage isSoft]
    odb::dbBlockage_destroy $blockage
    set turned [odb::dbBlockage_create $block [expr { $x_min - $left }] [expr { $y_min - $below }] \
      [expr { $x_max + $right }] [expr { $y_max + $above }] $inst]
    if { $soft } {
      $turned setSoft
    }
  }
  puts "Turned macro [$inst getName] from $orient to R0"
}
