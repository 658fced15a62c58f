set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set track_grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
set track_xs [$track_grid getGridX]
set track_origin [lindex $track_xs 0]
set track_pitch [expr {[lindex $track_xs 1] - $track_origin}]
set track_gap [expr {round(0.016 * $dbu)}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set outline [$inst getBBox]

  # PIN EDGE
  set left_pins 0
  set right_pins 0
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$outline xMin]} {
      incr left_pins
    } elseif {[$pin xMax] == [$outline xMax]} {
      incr right_pins
    }
  }
  if {$left_pins >= $right_pins} {
    set track_x [expr {[$outline xMin] - $track_gap}]
  } else {
    set track_x [expr {[$outline xMax] + $track_gap}]
  }

  # SHIFT TO THE NEAREST TRACK
  set phase [expr {($track_x - $track_origin) % $track_pitch}]
  set shift [expr {$phase > $track_pitch / 2 ? $track_pitch - $phase : -$phase}]
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts [format "macro %s moved %+.3f um" [$inst getName] [expr {double($shift) / $dbu}]]
}
