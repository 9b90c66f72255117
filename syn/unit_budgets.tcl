# Port budgets of the unit layouts, from the whole chip's netlist with the units kept
# Run by OpenSTA: BUDGET_NETLIST names the netlist, BUDGET_UNITS the unit modules
# and BUDGET_OUT the file to write.
set netlist $::env(BUDGET_NETLIST)
set units $::env(BUDGET_UNITS)
set out_file $::env(BUDGET_OUT)
set source_dir [file dirname [file normalize [info script]]]

# Slow corner, as in synthesis
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SIMPLE} {
  foreach lib [glob $platform/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz] {
    read_liberty $lib
  }
}
read_liberty [glob $platform/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
read_liberty $platform/fakeram7_2048x39.lib
read_verilog $netlist
link_design ams_top
read_sdc $source_dir/ams_top.sdc
set_units -time ps

# Unit instances right below the top, which is ams_core flattened into ams_top
# Places built unlike each other are written as variants (ams_pmp$3).
set places {}
foreach cell [get_cells *] {
  regsub {\$[0-9]+$} [get_property $cell ref_name] "" module
  if {[lsearch -exact $units $module] >= 0} {
    lappend places $cell $module
  }
}
foreach module $units {
  if {[lsearch -exact $places $module] < 0} {
    error "unit_budgets: no instance of $module in $netlist"
  }
}

# Reset nets
# The reset control's outputs and the checker hart's reset reach thousands of
# clear pins with no buffer until layout, which would put tens of
# nanoseconds on them here. We leave them out of the timing and make them
# due at half the period.
set reset_ports {rst_ni sys_rst_no hart_rst_no hart_rst_ni checker_rst_no}
foreach {cell module} $places {
  set reset_pins {}
  foreach pin [get_pins -of_objects $cell] {
    set name [lindex [split [get_full_name $pin] /] end]
    if {$name in $reset_ports} {
      lappend reset_pins $pin
    }
  }
  if {[llength $reset_pins] > 0} {
    set_false_path -through $reset_pins
  }
}
report_worst_slack -max
report_checks -path_delay max -format end -group_path_count 5

# Leaf pin or chip input that drives a net, through kept modules, as a kind
# (pin or port) and the object
proc net_driver {net} {
  foreach pin [get_pins -of_objects $net] {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    if {[get_property $pin is_hierarchical]} {
      return [net_driver [[$pin term] net]]
    }
    return [list pin $pin]
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] eq "input"} {
      return [list port $port]
    }
  }
  return {}
}

# Due time of every unit port bit
# The worst path through a bit has slack s and takes D = T - s of the
# T = period - uncertainty that it may take. An even split would put the bit
# at a + s / 2 for an arrival a, which leaves a unit that the path only
# passes through none of the slack. Stretching the path to T would put it at
# a * T / D, which leaves almost none to a short piece at either end. We take
# the mean of the two. Both rise with the arrival and with the required
# time, so a bit behind a gate in ams_top is never due before the bit that
# drives it. A bit wired straight to a chip input is due at that input's
# delay. A port with several places (the PMP check, and every unit of the
# checker hart) takes the latest time of any place on its inputs and the
# earliest on its outputs, which is the tighter side for the unit.
set cycle [expr {$clock_period - $setup_uncertainty}]
set chip_input_due [expr {$clock_period * $chip_share_max}]
array set due {}
array set seen {}
set untimed 0
foreach {cell module} $places {
  set prefix "[get_full_name $cell]/"
  foreach pin [get_pins -of_objects $cell] {
    set port [string range [get_full_name $pin] [string length $prefix] end]
    if {$port in {clk_i rst_ni}} {
      continue
    }
    set direction [get_property $pin direction]
    if {$port in $reset_ports} {
      set due([list $module $direction $port]) [expr {$clock_period * 0.5}]
      continue
    }
    set seen([list $module $direction $port]) 1
    if {$direction eq "input"} {
      set driver [net_driver [$pin net]]
    } else {
      set driver [net_driver [[$pin term] net]]
    }
    lassign $driver kind object
    if {$kind eq "port"} {
      set time $chip_input_due
    } elseif {$kind eq "pin"} {
      set arrival [expr {max([get_property $object arrival_max_rise], [get_property $object arrival_max_fall])}]
      set slack [get_property $object slack_max]
      if {![string is double -strict $arrival] || ![string is double -strict $slack]
          || abs($arrival) > 1e6 || abs($slack) > 1e6} {
        incr untimed
        continue
      }
      set even [expr {$arrival + $slack / 2.0}]
      set stretched [expr {$arrival * $cycle / ($cycle - $slack)}]
      set time [expr {($even + $stretched) / 2.0}]
    } else {
      incr untimed
      continue
    }
    set place_due([list $cell $direction $port]) $time
    set key [list $module $direction $port]
    if {![info exists due($key)]} {
      set due($key) $time
    } elseif {$direction eq "input"} {
      set due($key) [expr {max($due($key), $time)}]
    } else {
      set due($key) [expr {min($due($key), $time)}]
    }
  }
}

# Units without a clock (the PMP check)
# Their places see very different times, and the latest input with the
# earliest output would leave no room. Such a unit has only paths from its
# inputs to its outputs, and those take the same time whenever the inputs
# arrive, so we bound each input only by the time to the outputs: the
# narrowest window that any place leaves between that input and its earliest
# output. The outputs are then due at the end of the cycle and each input
# that much earlier.
foreach module $units {
  set clocked 0
  array unset window
  array set window {}
  foreach {cell place_module} $places {
    if {$place_module ne $module} {
      continue
    }
    if {[llength [get_pins -quiet [get_full_name $cell]/clk_i]] > 0} {
      set clocked 1
      break
    }
    set earliest_output ""
    foreach key [array names place_due [list $cell output *]] {
      if {$earliest_output eq "" || $place_due($key) < $earliest_output} {
        set earliest_output $place_due($key)
      }
    }
    if {$earliest_output eq ""} {
      continue
    }
    foreach key [array names place_due [list $cell input *]] {
      set port [lindex $key 2]
      set room [expr {$earliest_output - $place_due($key)}]
      if {![info exists window($port)] || $room < $window($port)} {
        set window($port) $room
      }
    }
  }
  if {$clocked || [array size window] == 0} {
    continue
  }
  foreach key [array names seen] {
    lassign $key key_module direction port
    if {$key_module ne $module} {
      continue
    }
    if {$direction eq "output"} {
      set due($key) $cycle
    } elseif {[info exists window($port)]} {
      set due($key) [expr {$cycle - $window($port)}]
    } else {
      set due($key) 0.0
    }
  }
  set narrowest ""
  foreach {port room} [array get window] {
    if {$narrowest eq "" || $room < [lindex $narrowest 1]} {
      set narrowest [list $port $room]
    }
  }
  puts [format "unit_budgets: %s has no clock, %s has the least time to the outputs, %.1f ps" \
    $module {*}$narrowest]
}
puts "unit_budgets: [array size due] port bits timed, $untimed without a timed path"

# Budget file
set out [open $out_file w]
puts $out "# Generated by syn/unit_budgets.tcl (make pnr-budgets) from the whole chip's"
puts $out "# netlist with the units kept. Do not edit by hand."
puts $out "# Time in ps after the launching edge at which a unit port bit is due."
foreach module $units {
  puts $out ""
  puts $out "set unit_due($module) {"
  foreach key [lsort -dictionary [array names due]] {
    lassign $key name direction port
    if {$name ne $module} {
      continue
    }
    puts $out [format "  %-6s %-40s %8.1f" $direction [list $port] $due($key)]
  }
  puts $out "}"
}
close $out
