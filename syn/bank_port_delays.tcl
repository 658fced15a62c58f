# SETTINGS
foreach name {PORT_DELAY_NETLIST PORT_DELAY_SDC PORT_DELAY_LIBS PORT_DELAY_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "bank_port_delays.tcl needs $name"
  }
}
set trace_depth 8

# DESIGN
foreach library $::env(PORT_DELAY_LIBS) {
  read_liberty $library
}
read_verilog $::env(PORT_DELAY_NETLIST)
link_design rwz_top
read_sdc $::env(PORT_DELAY_SDC)
# The uncertainty belongs to the bank's own constraints, so the paths here are measured without it.
set_clock_uncertainty 0 [all_clocks]

set banks [get_cells -filter "ref_name =~ rwz_bank*" *]
if {[llength $banks] == 0} {
  error "no instance of rwz_bank in $::env(PORT_DELAY_NETLIST)"
}

# UNITS AND NEIGHBOURS
# A unit is the instance at the first level of the top. Cells of the top itself are glue and are traced
# through to the units and ports behind them.
proc unit_of {pin} {
  set name [get_full_name $pin]
  if {[$pin is_top_level_port]} {
    regsub {\[.*$} $name {} name
    return "port:$name"
  }
  set levels [split $name /]
  if {[llength $levels] <= 2} {
    return ""
  }
  return [lindex $levels 0]
}

proc net_pins {pin} {
  set pins {}
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    lappend pins [$iterator next]
  }
  $iterator finish
  return $pins
}

proc drivers_of {pin} {
  set drivers {}
  foreach other [net_pins $pin] {
    if {[$other is_top_level_port]} {
      if {[get_property $other direction] eq "input"} {
        lappend drivers $other
      }
    } elseif {[$other is_driver]} {
      lappend drivers $other
    }
  }
  return $drivers
}

proc loads_of {pin} {
  set loads {}
  foreach other [net_pins $pin] {
    if {[$other is_top_level_port]} {
      if {[get_property $other direction] eq "output"} {
        lappend loads $other
      }
    } elseif {[$other is_load]} {
      lappend loads $other
    }
  }
  return $loads
}

proc units_behind {pin depth} {
  set key [get_full_name $pin]
  if {[info exists ::behind($key)]} {
    return $::behind($key)
  }
  set ::behind($key) [find_units_behind $pin $depth]
  return $::behind($key)
}

proc find_units_behind {pin depth} {
  set unit [unit_of $pin]
  if {$unit ne ""} {
    return [list $unit]
  }
  if {$depth == 0} {
    return {glue}
  }
  set units {}
  foreach input [get_pins -of_objects [$pin instance] -filter "direction == input"] {
    foreach driver [drivers_of $input] {
      lappend units {*}[units_behind $driver [expr {$depth - 1}]]
    }
  }
  return [lsort -unique $units]
}

proc units_ahead {pin depth} {
  set key [get_full_name $pin]
  if {[info exists ::ahead($key)]} {
    return $::ahead($key)
  }
  set ::ahead($key) [find_units_ahead $pin $depth]
  return $::ahead($key)
}

proc find_units_ahead {pin depth} {
  set unit [unit_of $pin]
  if {$unit ne ""} {
    return [list $unit]
  }
  if {$depth == 0} {
    return {glue}
  }
  set units {}
  foreach output [get_pins -of_objects [$pin instance] -filter "direction == output"] {
    foreach load [loads_of $output] {
      lappend units {*}[units_ahead $load [expr {$depth - 1}]]
    }
  }
  return [lsort -unique $units]
}

# TIMES
# report_arrival and report_required give min:max for rise and fall. Only the min figures count here.
proc min_figures {command pin} {
  sta::redirect_string_begin
  $command $pin
  set text [sta::redirect_string_end]
  set figures {}
  foreach {all edge min} [regexp -all -inline {([rf]) (-?[0-9.]+):} $text] {
    lappend figures $min
  }
  return $figures
}

# Start of the earliest path to a pin: a register or macro by its clock pin, else a port of the top.
proc earliest_start {pin} {
  set path [sta::vertex_worst_arrival_path [lindex [$pin vertices] 0] min]
  if {$path eq "NULL"} {
    return "-"
  }
  set start "-"
  foreach point [$path pins] {
    if {[get_property $point is_register_clock]} {
      return [file dirname [get_full_name $point]]
    }
    if {[$point is_top_level_port]} {
      set start "port:[get_full_name $point]"
    }
  }
  return $start
}

# Per unit across the ports: the earliest arrival at an input, the latest requirement at an output.
proc note_extreme {direction unit value pin sense} {
  set key [list $direction $unit]
  if {![info exists ::extreme($key)]} {
    set ::extreme($key) [list $value $pin]
  }
  set held [lindex $::extreme($key) 0]
  if {($sense eq "min" && $value < $held) || ($sense eq "max" && $value > $held)} {
    set ::extreme($key) [list $value $pin]
  }
  incr ::extreme_bits($key)
}

proc list_min {values} {
  return [tcl::mathfunc::min {*}$values]
}

proc list_max {values} {
  return [tcl::mathfunc::max {*}$values]
}

# SEQUENTIAL CELLS OF THE BANKS
set bank_names {}
foreach bank $banks {
  lappend bank_names [get_full_name $bank]
}
proc in_bank {name} {
  return [expr {[lsearch -exact $::bank_names [lindex [split $name /] 0]] >= 0}]
}
set bank_sequential {}
foreach cell [all_registers -cells] {
  if {[in_bank [get_full_name $cell]]} {
    lappend bank_sequential $cell
  }
}
foreach memory [get_lib_cells -filter "is_memory == 1" */*] {
  foreach cell [get_cells -hierarchical -filter "ref_name == [get_name $memory]" *] {
    if {[in_bank [get_full_name $cell]]} {
      lappend bank_sequential $cell
    }
  }
}
set bank_sequential [lsort -unique $bank_sequential]
puts "[llength $bank_sequential] registers and macros in [llength $banks] banks"

set report [open $::env(PORT_DELAY_REPORT) w]
puts $report "# bank pin direction units ps start"

# INPUTS
# The registers and macros of the banks launch nothing, so an arrival at a bank input comes from a
# register of the shared units or from a port of the top at its own minimum input delay.
set_disable_timing $bank_sequential
foreach bank $banks {
  foreach pin [get_pins -of_objects $bank -filter "direction == input"] {
    set drivers [drivers_of $pin]
    if {[llength $drivers] == 0} {
      puts $report "[get_full_name $bank] [get_full_name $pin] input undriven - -"
      continue
    }
    set units {}
    set value "-"
    set start "-"
    foreach driver $drivers {
      lappend units {*}[units_behind $driver $trace_depth]
      set arrivals [min_figures report_arrival $driver]
      if {[llength $arrivals] && ($value eq "-" || [list_min $arrivals] < $value)} {
        set value [format %.1f [list_min $arrivals]]
        set start [earliest_start $driver]
      }
    }
    if {$value ne "-"} {
      foreach unit [lsort -unique $units] {
        note_extreme input $unit $value [get_full_name $pin] min
      }
    }
    set units [join [lsort -unique $units] +]
    puts $report "[get_full_name $bank] [get_full_name $pin] input $units $value $start"
  }
}
unset_disable_timing $bank_sequential

# OUTPUTS
# A path that enters a bank again is false here, so the hold requirement seen at a bank output comes
# from a register of the shared units or from a port of the top. The latest of these requirements, with
# the clock at zero, is the least minimum output delay that covers them.
set entry_pins {}
foreach bank $banks {
  foreach pin [get_pins -of_objects $bank -filter "direction == input"] {
    foreach load [loads_of $pin] {
      if {[$load is_top_level_port] || ![in_bank [get_full_name $load]]} {
        continue
      }
      if {![get_property $load is_clock] && ![get_property $load is_register_clock]} {
        lappend entry_pins $load
      }
    }
  }
}
set entry_pins [lsort -unique $entry_pins]
puts "[llength $entry_pins] pins where paths enter a bank"
set_false_path -hold -through $entry_pins
foreach bank $banks {
  set bank_name [get_full_name $bank]
  foreach pin [get_pins -of_objects $bank -filter "direction == output"] {
    set units {}
    set requireds {}
    foreach load [loads_of $pin] {
      if {![$load is_top_level_port] && [in_bank [get_full_name $load]]} {
        continue
      }
      lappend units {*}[units_ahead $load $trace_depth]
      lappend requireds {*}[min_figures report_required $load]
    }
    if {[llength $units] == 0} {
      puts $report "$bank_name [get_full_name $pin] output unread - -"
      continue
    }
    set value [expr {[llength $requireds] ? [format %.1f [list_max $requireds]] : "-"}]
    if {$value ne "-"} {
      foreach unit [lsort -unique $units] {
        note_extreme output $unit $value [get_full_name $pin] max
      }
    }
    set units [join [lsort -unique $units] +]
    puts $report "$bank_name [get_full_name $pin] output $units $value -"
  }
}
close $report

# SUMMARY
# Inputs give the earliest arrival, outputs the latest hold requirement, both in ps from an ideal clock.
# A unit of the banks or "glue" names a path that the trace could not follow to a shared unit.
puts [format "%-7s %-28s %6s %9s  %s" direction unit bits ps pin]
foreach key [lsort [array names ::extreme]] {
  lassign $key direction unit
  lassign $::extreme($key) value pin
  puts [format "%-7s %-28s %6d %9.1f  %s" $direction $unit $::extreme_bits($key) $value $pin]
}
