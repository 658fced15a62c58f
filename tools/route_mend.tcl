# MEND
set markers_left [finish_route]
puts "finish_route: $markers_left markers left"
