set report_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set paths_file [file join $::env(REPORTS_DIR) 6_signoff_paths.rpt]
set report [open $report_file w]

# SLACK PER CORNER
file delete $paths_file
foreach corner $::env(CORNERS) {
  puts $report [format "setup_slack_ps %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_slack_ps %s %.1f" $corner [worst_slack -min -corner $corner]]
  report_checks -path_delay max -corner $corner -group_path_count 5 -fields {fanout} >> $paths_file
  report_checks -path_delay min -corner $corner -group_path_count 5 >> $paths_file
}

# CELLS AND AREA
set block [ord::get_db_block]
set microns [[ord::get_db_tech] getDbUnitsPerMicron]
set physical_types {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE ENDCAP_POST}
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical_types [$master getType]] < 0} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $microns / $microns}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $microns / $microns}]
puts $report [format "cells %d" $cells]
puts $report [format "macros %d" $macros]
puts $report [format "cell_area_um2 %.1f" $cell_area]
puts $report [format "macro_area_um2 %.1f" $macro_area]
puts $report [format "die_area_um2 %.1f" $die_area]
puts $report [format "utilisation_percent %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "unrouted_nets %d" $unrouted]
close $report
