# MEND AND CHECK AGAIN
set markers_left [finish_route]
puts "finish_route: $markers_left markers left"
drt::check_drc -output_file [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
