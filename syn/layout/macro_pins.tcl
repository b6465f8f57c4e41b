# The macros bring their signal pins out as a column of M4 rectangles, 0.024
# um deep, on one edge. Their abstracts leave M4 open from the pins to the M4
# obstruction 0.1 um inside, and in fakeregfile_128x64 and fakeregfile_64x64
# the ends of the M4 power stripes lie in that gap, 0.048 um in and 0.024 um
# above or below some pins.
#
# Every macro moves sideways by at most half an M5 pitch, so that no M5 track
# runs through its column of M4 pins. A via dropped into a pin from a track
# over it reached past the pin into the gap.
#
# The router still took some pins through the gap, by a stub that ran from
# a pin beside a stripe end to a via short of the M4 obstruction, closer to
# the stripe than the spacing of wide metal (spacing and end-of-line faults).
# In front of each pin within that spacing of a stripe, an M4 routing
# obstruction as tall as the pin fills the gap beyond the reach of a via set
# into the pin, plus one spacing. Every other pin keeps its vias in the gap.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set m4 [$tech findLayer M4]
set m5 [$tech findLayer M5]
set m4_spacing [$m4 getSpacing]
set tracks [lsort -integer [[$block findTrackGrid $m5] getGridX]]
set pitch [expr {[lindex $tracks 1] - [lindex $tracks 0]}]

proc pin_column {inst} {
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] eq "M4"} {
          set bbox [$iterm getBBox]
          return [list [$bbox xMin] [$bbox xMax]]
        }
      }
    }
  }
  return {}
}

# Widest reach on M4, either side of its centre, of a via from M4 to M5
proc via_reach {tech m4 m5} {
  set reach 0
  foreach via [$tech getVias] {
    if {[$via getBottomLayer] ne $m4 || [$via getTopLayer] ne $m5} {
      continue
    }
    foreach box [$via getBoxes] {
      if {[$box getTechLayer] eq $m4} {
        set reach [expr {max($reach, -[$box xMin], [$box xMax])}]
      }
    }
  }
  if {$reach == 0} {
    error "no via from M4 to M5 in the technology"
  }
  return $reach
}
set reach [via_reach $tech $m4 $m5]

# Depth of the M4 obstruction behind the pin edge, 0 where it covers the pins
proc obstruction_depth {master} {
  set depths {}
  foreach obstruction [$master getObstructions] {
    if {[[$obstruction getTechLayer] getName] eq "M4"} {
      lappend depths [$obstruction xMin] [expr {[$master getWidth] - [$obstruction xMax]}]
    }
  }
  if {$depths eq ""} {
    return 0
  }
  return [tcl::mathfunc::min {*}$depths]
}

# Spans {low high} in the master of the M4 signal pins that lie closer to an
# M4 power stripe end inside the gap than the stripe's own spacing
proc pins_beside_stripes {master m4 depth} {
  set stripes {}
  set pins {}
  foreach mterm [$master getMTerms] {
    set power [expr {[$mterm getSigType] in {POWER GROUND}}]
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] ne $m4} {
          continue
        }
        if {$power} {
          set inner [expr {min([$box xMin], [$master getWidth] - [$box xMax])}]
          if {$inner < $depth} {
            lappend stripes [list [$box yMin] [$box yMax] [$m4 getSpacing [$box getDY] [$box getDX]]]
          }
        } else {
          lappend pins [list [$box yMin] [$box yMax]]
        }
      }
    }
  }
  set beside {}
  foreach pin $pins {
    lassign $pin low high
    foreach stripe $stripes {
      lassign $stripe stripe_low stripe_high spacing
      if {$low < $stripe_high + $spacing && $high > $stripe_low - $spacing} {
        lappend beside $pin
        break
      }
    }
  }
  return $beside
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set column [pin_column $inst]
  if {$column eq ""} {
    continue
  }
  lassign $column low high

  # OFF THE M5 TRACKS
  # Centre the column between the two tracks nearest to it.
  set first [lindex $tracks 0]
  set below [expr {$first + (($low + $high) / 2 - $first) / $pitch * $pitch}]
  set shift [expr {$below + $pitch / 2 - ($low + $high) / 2}]
  set inside 0
  foreach track [list $below [expr {$below + $pitch}]] {
    if {$track >= $low && $track <= $high} {
      set inside 1
    }
  }
  if {$inside} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
    puts "macro [$inst getName] moves by $shift database units off the M5 tracks"
  }

  # CLOSE THE GAP BESIDE THE STRIPE ENDS
  lassign [pin_column $inst] low high
  set master [$inst getMaster]
  set bbox [$inst getBBox]
  set depth [obstruction_depth $master]
  switch [$inst getOrient] {
    R0 - MX {
      if {$low != [$bbox xMin]} {
        error "macro [$inst getName]: its M4 pins are not on its left edge"
      }
      set gap_low [expr {($low + $high) / 2 + $reach + $m4_spacing}]
      set gap_high [expr {[$bbox xMin] + $depth}]
    }
    R180 - MY {
      if {$high != [$bbox xMax]} {
        error "macro [$inst getName]: its M4 pins are not on its right edge"
      }
      set gap_low [expr {[$bbox xMax] - $depth}]
      set gap_high [expr {($low + $high) / 2 - $reach - $m4_spacing}]
    }
    default {
      error "macro [$inst getName]: orientation [$inst getOrient] turns its M4 pin column"
    }
  }
  if {$gap_high <= $gap_low} {
    continue
  }
  set flipped [expr {[$inst getOrient] in {MX R180}}]
  set pieces 0
  foreach pin [pins_beside_stripes $master $m4 $depth] {
    lassign $pin pin_low pin_high
    if {$flipped} {
      set y_low [expr {[$bbox yMax] - $pin_high}]
      set y_high [expr {[$bbox yMax] - $pin_low}]
    } else {
      set y_low [expr {[$bbox yMin] + $pin_low}]
      set y_high [expr {[$bbox yMin] + $pin_high}]
    }
    odb::dbObstruction_create $block $m4 $gap_low $y_low $gap_high $y_high
    incr pieces
  }
  puts "macro [$inst getName]: $pieces pins beside stripe ends closed off behind"
}
