# ARGUMENTS
set options [dict merge {-threads 1 -effort medium -dont_use {} -descend {} -resets {} -params {} -stages {}} \
  $argv]
foreach key {-top -filelist -sdc -libs -netlist} {
  if {![dict exists $options $key]} {
    error "synth.tcl needs $key"
  }
}
set top [dict get $options -top]
set netlist [dict get $options -netlist]
set descend [dict get $options -descend]

# SOURCES
# Paths in a file list count from the folder of the list, as with -F.
proc list_sources {file_list} {
  set folder [file dirname $file_list]
  set channel [open $file_list r]
  set sources {}
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend sources [file join $folder $line]
  }
  close $channel
  return $sources
}

# LIBRARIES
# The first library sets the time unit, so the cells (ps) come before the macros (ns).
foreach library [dict get $options -libs] {
  read_liberty $library
}
set_dont_use [dict get $options -dont_use]
set_thread_count [dict get $options -threads]

# BUILD
# Logic is optimised across module borders, and every cell is then grouped into the module that holds
# it, so the reports below can charge cells and paths to their unit.
set_keep_hierarchy -all -across
set_design_rules -same_polarity
if {[dict get $options -resets] ne {}} {
  set_reset_inputs [dict get $options -resets]
}
set parameters {}
foreach assignment [dict get $options -params] {
  lappend parameters -parameter $assignment
}
read_rtl -top $top {*}$parameters [list_sources [dict get $options -filelist]]
read_sdc [dict get $options -sdc]
set stages {}
if {[dict get $options -stages] ne {}} {
  set stages [list -stages [dict get $options -stages]]
}
synthesize -effort [dict get $options -effort] {*}$stages
write_netlist $netlist

# UNIT OF A NAME
# A unit is the first instance below the top, or below an instance named in -descend.
proc unit_of {name descend} {
  set levels [lrange [split [string map {/ .} $name] .] 0 end-1]
  set path {}
  set unit $::top
  foreach level $levels {
    lappend path $level
    regsub {\[.*$} $level {} instance
    if {[string match u_* $instance]} {
      set unit [join $path .]
      if {[lsearch -exact $descend $instance] < 0} {
        break
      }
    }
  }
  return $unit
}

# CELLS BY UNIT
array set unit_cells {}
array set unit_registers {}
array set unit_macros {}
array set unit_area {}
set endpoints {}
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell] $descend]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_registers($unit) 0
    set unit_macros($unit) 0
    set unit_area($unit) 0.0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    incr unit_macros($unit)
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      lappend endpoints $pin
    }
  } elseif {[string match DFF* [get_property $cell ref_name]]} {
    incr unit_registers($unit)
  }
}
foreach pin [all_registers -data_pins] {
  if {[string match */D [get_full_name $pin]]} {
    lappend endpoints $pin
  }
}

# SLACK BY UNIT
# Ends are grouped by register name within their unit, with indexes and cell tags dropped.
proc group_of {name unit} {
  set path [string map {/ .} [file dirname $name]]
  set prefix [string map {/ .} $unit].
  if {[string first $prefix $path] == 0} {
    set path [string range $path [string length $prefix] end]
  }
  regsub {\$.*$} $path {} path
  regsub -all {\[[^]]*\]} $path {} path
  return $path
}

array set unit_slack {}
array set unit_worst {}
array set unit_failing {}
array set group_slack {}
array set group_worst {}
array set group_bits {}
array set group_failing {}
array set unit_groups {}
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  set name [get_full_name $pin]
  set unit [unit_of $name $descend]
  set group [list $unit [group_of $name $unit]]
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
    set unit_worst($unit) $pin
  }
  if {![info exists group_slack($group)]} {
    lappend unit_groups($unit) $group
    set group_slack($group) $slack
    set group_worst($group) $pin
  } elseif {$slack < $group_slack($group)} {
    set group_slack($group) $slack
    set group_worst($group) $pin
  }
  incr group_bits($group)
  if {$slack < 0} {
    incr unit_failing($unit)
    incr group_failing($group)
  }
}
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  if {![info exists unit_slack(outputs)] || $slack < $unit_slack(outputs)} {
    set unit_slack(outputs) $slack
    set unit_worst(outputs) $port
  }
  if {$slack < 0} {
    incr unit_failing(outputs)
  }
}

# REPORTS
report_results
puts "\nUNITS (setup slack in ps by ideal clocks before repair; late ends counted below 0)"
puts [format "%-34s %9s %9s %6s %12s %10s %6s" unit cells registers macros area(um2) slack late]
foreach unit [lsort [array names unit_cells]] {
  set slack [expr {[info exists unit_slack($unit)] ? [format %.1f $unit_slack($unit)] : "-"}]
  set late [expr {[info exists unit_failing($unit)] ? $unit_failing($unit) : 0}]
  puts [format "%-34s %9d %9d %6d %12.1f %10s %6d" $unit $unit_cells($unit) $unit_registers($unit) \
    $unit_macros($unit) $unit_area($unit) $slack $late]
}
set late [expr {[info exists unit_failing(outputs)] ? $unit_failing(outputs) : 0}]
puts [format "%-34s %9s %9s %6s %12s %10.1f %6d" outputs - - - - $unit_slack(outputs) $late]

puts "\nLATEST REGISTERS BY UNIT (worst bit of each, with its start)"
foreach unit [lsort [array names unit_worst]] {
  if {$unit eq "outputs"} {
    continue
  }
  set groups {}
  foreach group $unit_groups($unit) {
    lappend groups [list $group_slack($group) $group]
  }
  puts "\n--- $unit"
  foreach entry [lrange [lsort -real -index 0 $groups] 0 4] {
    set group [lindex $entry 1]
    set late [expr {[info exists group_failing($group)] ? $group_failing($group) : 0}]
    puts [format "%s: %d of %d bits late" [lindex $group 1] $late $group_bits($group)]
    report_checks -to $group_worst($group) -format end
  }
}

puts "\nWORST PATH BY UNIT"
foreach unit [lsort [array names unit_worst]] {
  if {$unit_slack($unit) >= 1e29} {
    continue
  }
  puts "\n--- $unit"
  report_checks -to $unit_worst($unit)
}

puts "\nESTIMATE OF THE LAYOUT"
report_estimate -path_count 2
