# Every macro moves sideways by at most half an M5 pitch, so that no M5 track
# runs through its column of M4 pins. The router then reaches those pins along
# their M4 tracks from outside the macro. A via dropped into a pin from an M5
# track reaches past the pin into the macro, where the power stripes of
# fakeregfile_128x64 and fakeram7_2048x39 begin 0.048 um from the pin edge.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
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

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set column [pin_column $inst]
  if {$column eq ""} {
    continue
  }
  lassign $column low high

  # Centre the column between the two tracks nearest to it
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
}
