set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# DATA MACRO CHANNELS
if {[info exists ::data_macro_channels]} {
  foreach blockage $::data_macro_channels {
    odb::dbBlockage_destroy $blockage
  }
  set ::data_macro_channels {}
}

# TRACK PATTERNS
proc track_pattern {block layer} {
  set grid [$block findTrackGrid [[ord::get_db_tech] findLayer $layer]]
  set xs [$grid getGridX]
  return [list [lindex $xs 0] [expr {[lindex $xs 1] - [lindex $xs 0]}]]
}

# Offset of a track grid as seen from a pin edge, positive inside the macro, in [-pitch/2, pitch/2).
proc inward_phase {edge outward origin pitch} {
  set phase [expr {($outward * ($edge - $origin)) % $pitch}]
  return [expr {$phase >= $pitch / 2 ? $phase - $pitch : $phase}]
}

lassign [track_pattern $block M5] m5_origin m5_pitch
lassign [track_pattern $block M3] m3_origin m3_pitch
set m5_target [expr {-round(0.016 * $dbu)}]
set m3_low [expr {round(0.002 * $dbu)}]
set m3_high [expr {round(0.016 * $dbu)}]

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
    set edge [$outline xMin]
    set outward -1
  } else {
    set edge [$outline xMax]
    set outward 1
  }

  # SHIFT
  # The smallest move that puts an M5 track at the target, then the nearest one of its neighbours, one
  # M5 pitch apart, that keeps every M3 track out of the band just inside the edge.
  set m5_phase [inward_phase $edge $outward $m5_origin $m5_pitch]
  set base [expr {$outward * (($m5_target - $m5_phase) % $m5_pitch)}]
  set candidates [lsort -command {apply {{a b} {expr {abs($a) - abs($b)}}}} \
    [list $base [expr {$base - $m5_pitch}] [expr {$base + $m5_pitch}] [expr {$base - 2 * $m5_pitch}] \
      [expr {$base + 2 * $m5_pitch}]]]
  set shift {}
  foreach candidate $candidates {
    set m3_phase [inward_phase [expr {$edge + $candidate}] $outward $m3_origin $m3_pitch]
    if {$m3_phase < $m3_low || $m3_phase > $m3_high} {
      set shift $candidate
      break
    }
  }
  if {$shift eq {}} {
    error "no position for macro [$inst getName] keeps the M3 tracks off its pin edge"
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts [format "macro %s moved %+.3f um, M3 track %+.3f um inside the pin edge" [$inst getName] \
    [expr {double($shift) / $dbu}] [expr {double([inward_phase [expr {$edge + $shift}] $outward \
    $m3_origin $m3_pitch]) / $dbu}]]
}
