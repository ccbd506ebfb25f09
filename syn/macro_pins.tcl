# Macro pin access after macro placement

set block [ord::get_db_block]

# List the signal pins of a macro on horizontal layers, as placed
proc macro_pin_boxes {inst} {
  set boxes {}
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] ne "SIGNAL" } {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        set layer [$shape getTechLayer]
        if { $layer ne "NULL" && [$layer getDirection] eq "HORIZONTAL" } {
          lappend boxes [list $layer [$iterm getBBox]]
          break
        }
      }
    }
  }
  return $boxes
}

# Find the width of a cut from the vias of the technology
proc cut_width {cut} {
  foreach via [[[ord::get_db] getTech] getVias] {
    foreach shape [$via getBoxes] {
      if { [$shape getTechLayer] eq $cut } {
        return [$shape getDX]
      }
    }
  }
  error "no via of the technology has a cut on [$cut getName]"
}

# Keep vias off the macro pins. Some macros start their supply rails 0.024 um
# inside their pins, so the M4 enclosure of a via dropped onto a pin reaches the
# rail. Block the cut layer above each pin on every track from the pin's outer
# edge to where the macro's M4 obstruction begins, so that each pin is left
# along its track and the wire turns up outside the macro.
set keepout_inside [ord::microns_to_dbu 0.100]
set blocked 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  foreach entry [macro_pin_boxes $inst] {
    lassign $entry layer pin
    set cut [$layer getUpperLayer]
    set above [$cut getUpperLayer]
    set tracks [[$block findTrackGrid $above] getGridX]
    set pitch [expr { [lindex $tracks 1] - [lindex $tracks 0] }]
    set first [lindex $tracks 0]
    set half_cut [expr { [cut_width $cut] / 2 }]

    # Find the span from the outer edge inwards
    if { [$pin xMin] - [$box xMin] < [$box xMax] - [$pin xMax] } {
      set low [$pin xMin]
      set high [expr { [$pin xMin] + $keepout_inside }]
    } else {
      set low [expr { [$pin xMax] - $keepout_inside }]
      set high [$pin xMax]
    }

    # Widen it to whole cuts on the tracks it touches
    set track_low [expr { $first + int(ceil(double($low - $half_cut - $first) / $pitch)) * $pitch }]
    set track_high [expr { $first + int(floor(double($high + $half_cut - $first) / $pitch)) * $pitch }]
    if { $track_high < $track_low } {
      continue
    }
    odb::dbObstruction_create $block $cut [expr { $track_low - $half_cut }] [$pin yMin] \
      [expr { $track_high + $half_cut }] [$pin yMax]
    incr blocked
  }
}
puts "Blocked vias on $blocked macro pins"
