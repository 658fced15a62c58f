# Places the LLC data macros in columns before the macro placer places the other macros.
#
# Each lane's data sub-array has two columns of four fakeram7_256x256, rows from the bottom up. Lane 0
# takes the left edge of the core and the left half of a back-to-back pair at the centre, and lane 1 the
# right half of that pair and the right edge, so the two columns of a lane face each other across the
# cells between them. While the macro placer runs, a hard placement blockage 15 um wide in front of
# each column's pin edge keeps other macros out of the space where the 523 pins of each macro leave it.
# Taps and end caps go there after it, so flow/macro_align.tcl removes the blockages.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

set channel_width 15.0
set column_gap 4.0
set pair_gap 4.0

set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_cx [expr {([$core xMin] + [$core xMax]) / (2.0 * $dbu)}]
set core_cy [expr {([$core yMin] + [$core yMax]) / (2.0 * $dbu)}]

# DATA MACROS BY LANE, ROW AND COLUMN
set ::data_macro_channels {}
set data_macros [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeram7_256x256"} {
    continue
  }
  # The netlist's names keep the escapes of their brackets.
  set name [string map {\\ {}} [$inst getName]]
  if {![regexp {g_lane\[(\d+)\]\.u_lane/u_data_ram/g_macro\.g_row\[(\d+)\]\.g_col\[(\d+)\]} $name -> lane row col]} {
    error "data macro [$inst getName] does not name its lane, row and column"
  }
  dict set data_macros [list $lane $row $col] $inst
}
if {[dict size $data_macros] != 16} {
  error "expected 16 data macros, found [dict size $data_macros]"
}

# COLUMN PLACEMENT
# The macro's pins are on its left edge at R0, so MY turns them to the right.
proc place_column {lane col x orient} {
  global block dbu data_macros column_gap channel_width core_cy
  set first [dict get $data_macros [list $lane 0 $col]]
  set width [expr {double([[$first getMaster] getWidth]) / $dbu}]
  set height [expr {double([[$first getMaster] getHeight]) / $dbu}]
  set column_height [expr {4 * $height + 3 * $column_gap}]
  set bottom [expr {$core_cy - $column_height / 2.0}]
  set top [expr {$bottom + $column_height}]
  set y $bottom

  foreach row {0 1 2 3} {
    set inst [dict get $data_macros [list $lane $row $col]]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
    $inst setPlacementStatus FIRM
    puts [format "data macro %s at %.3f %.3f %s" [$inst getName] $x $y $orient]
    set y [expr {$y + $height + $column_gap}]
  }

  if {$orient eq "MY"} {
    set channel [list [expr {$x + $width}] $bottom [expr {$x + $width + $channel_width}] $top]
  } else {
    set channel [list [expr {$x - $channel_width}] $bottom $x $top]
  }
  lappend ::data_macro_channels [odb::dbBlockage_create $block {*}[lmap value $channel {expr {round($value * $dbu)}}]]
  return $width
}

set width [place_column 0 0 $core_lx MY]
place_column 0 1 [expr {$core_cx - $pair_gap / 2.0 - $width}] R0
place_column 1 0 [expr {$core_cx + $pair_gap / 2.0}] MY
place_column 1 1 [expr {$core_ux - $width}] R0
