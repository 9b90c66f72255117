# Hart reset paths through set and clear arcs into logic that keeps running
# Sourced on a linked design with its constraints. Reads reset_paths_report
# (the report file) and writes the verdict to ::reset_paths_result.

# Each hart with its registers and the net that blocks its outputs. The first
# prefix is the hart itself, and any further one names a register outside it
# that its reset clears. The checker hart's outputs are taken raw into the
# lockstep unit's compare register, and the block selects constants after it.
set reset_paths_harts {
  {u_core} hart_block
  {gen_lockstep.u_checker_core gen_lockstep.u_lockstep.u_out_line.checker_out_cmp_q}
  gen_lockstep.u_lockstep.u_out_line.checker_block_cmp_q
}

# Instance of a pin name, or the name itself for a port
proc reset_paths_instance {pin} {
  set slash [string last / $pin]
  if {$slash < 0} {
    return $pin
  }
  return [string range $pin 0 [expr {$slash - 1}]]
}

# Instance or pin under a hierarchy prefix, or a bit of a register prefix
proc reset_paths_match {prefix name} {
  set rest [string range $name [string length $prefix] end]
  return [expr {[string equal -length [string length $prefix] $prefix $name]
                && ($rest eq "" || [string index $rest 0] in {. [ /})}]
}

proc reset_paths_in_hart {name harts} {
  foreach {prefixes net} $harts {
    foreach prefix $prefixes {
      if {[reset_paths_match $prefix $name]} {
        return 1
      }
    }
  }
  return 0
}

set report [open $reset_paths_report w]
set failures {}
set clear_arcs_enabled $::sta_preset_clear_arcs_enabled
set recovery_enabled $::sta_recovery_removal_checks_enabled
set ::sta_preset_clear_arcs_enabled 0

# Set and clear pins of every register
set async_pins [dict create]
foreach pin [all_registers -async_pins] {
  dict set async_pins [get_full_name $pin] $pin
}

# Harts, their reset pins and their block nets
# Every hart reset comes from a flop, and those flops are the start of every
# path below. A block net that a present hart lacks fails the check, and the
# paths are searched all the same so that they can be listed.
puts $report "section harts"
set hart_async_pins {}
set cased_pins {}
set main_hart [lindex $reset_paths_harts 0 0]
foreach {prefixes net_name} $reset_paths_harts {
  set hart [lindex $prefixes 0]
  set counts [dict create]
  set pins {}
  foreach prefix $prefixes {
    dict set counts $prefix 0
    dict for {name pin} $async_pins {
      if {[reset_paths_match $prefix $name]} {
        lappend pins $pin
        dict incr counts $prefix
      }
    }
  }
  if {[dict get $counts $hart] == 0} {
    if {$hart eq $main_hart} {
      lappend failures "no set or clear pin in $hart"
    }
    puts $report "hart $hart absent"
    continue
  }
  foreach prefix [lrange $prefixes 1 end] {
    puts $report "hart $hart register $prefix set_clear_pins [dict get $counts $prefix]"
    if {[dict get $counts $prefix] == 0} {
      lappend failures "no set or clear pin in $prefix"
    }
  }
  lappend hart_async_pins {*}$pins
  set net [get_nets -quiet $net_name]
  set driver {}
  if {[llength $net] == 1} {
    set driver [get_pins -quiet -of_objects $net -filter "direction == output"]
  }
  if {[llength $driver] != 1} {
    lappend failures "block net $net_name of $hart missing"
    puts $report "hart $hart set_clear_pins [llength $pins] block $net_name missing"
    continue
  }
  set_case_analysis 1 $driver
  lappend cased_pins $driver
  puts $report "hart $hart set_clear_pins [llength $pins] block $net_name driver [get_full_name $driver]"
}

# Hart reset flops, and every set and clear pin that each one drives
puts $report "section starts"
# The fan-in holds the tied set and clear pins themselves, which are left out
set start_pins {}
if {[llength $hart_async_pins] > 0} {
  foreach pin [get_fanin -to $hart_async_pins -flat -startpoints_only] {
    if {![dict exists $async_pins [get_full_name $pin]]} {
      lappend start_pins $pin
    }
  }
}
set starts {}
if {[llength $start_pins] > 0} {
  set starts [get_cells -of_objects $start_pins]
}
if {[llength $starts] == 0} {
  lappend failures "no hart reset flop found"
}
set cleared_pins [dict create]
foreach start $starts {
  set outputs [get_pins -of_objects $start -filter "direction == output"]
  set count 0
  foreach pin [get_fanout -from $outputs -flat -endpoints_only] {
    set name [get_full_name $pin]
    if {[dict exists $async_pins $name]} {
      dict set cleared_pins $name $pin
      incr count
    }
  }
  if {$count == 0} {
    lappend failures "[get_full_name $start] drives no set or clear pin"
  }
  puts $report "start [get_full_name $start] reset_pins $count"
}

# Paths from the reset flops through a set or clear arc
# One path for each endpoint is enough to fail it. Names are copied out
# before any other query, which may free the paths.
set ::sta_preset_clear_arcs_enabled 1
set ::sta_recovery_removal_checks_enabled 1
set path_limit 1000000
set found {}
if {[llength $starts] > 0 && [dict size $cleared_pins] > 0} {
  set cleared_cells [get_cells -of_objects [dict values $cleared_pins]]
  set through [get_pins -of_objects $cleared_cells -filter "direction == output"]
  foreach path_end [find_timing_paths -from $starts -through $through \
                      -group_path_count $path_limit -endpoint_path_count 1] {
    set points [lmap point [get_property $path_end points] {get_full_name [get_property $point pin]}]
    lappend found [list [get_full_name [get_property $path_end endpoint]] \
                     [get_property $path_end slack] $points]
  }
}
if {[llength $found] >= $path_limit} {
  lappend failures "path search stopped at $path_limit paths"
}

# Endpoints outside the harts and outside every other flop on a hart reset,
# since such a flop is in reset itself when the path arrives
set reset_domain [dict create]
dict for {name pin} $cleared_pins {
  dict set reset_domain [reset_paths_instance $name] 1
}
puts $report "section paths"
set inside 0
set unblocked 0
set endpoint_counts [dict create]
set endpoint_example [dict create]
foreach entry $found {
  lassign $entry endpoint slack points
  set instance [reset_paths_instance $endpoint]
  if {[reset_paths_in_hart $instance $reset_paths_harts] || [dict exists $reset_domain $instance]} {
    incr inside
    continue
  }
  set cleared {}
  foreach pin $points {
    if {[dict exists $cleared_pins $pin]} {
      set cleared [reset_paths_instance $pin]
      break
    }
  }
  if {$cleared eq ""} {
    lappend failures "path to $endpoint passes no reset pin of the list"
    continue
  }
  puts $report "path [reset_paths_instance [lindex $points 0]] $cleared $endpoint $slack"
  incr unblocked
  set register [regsub -all {\[[0-9]+\]|\$_[A-Z0-9_]+_|/.*$} $endpoint ""]
  dict incr endpoint_counts $register
  if {![dict exists $endpoint_example $register]} {
    dict set endpoint_example $register $cleared
  }
}

# One line for each register, macro or port, with bits and pins together
puts $report "section endpoints"
dict for {register count} $endpoint_counts {
  puts $report "endpoint $register paths $count first_reset_flop [dict get $endpoint_example $register]"
}
if {$unblocked > 0} {
  lappend failures "$unblocked unblocked paths"
}
if {[llength $starts] > 0 && $inside == 0} {
  lappend failures "no path through a set or clear arc found at all"
}

set ::reset_paths_result [expr {[llength $failures] == 0 ? "pass" : "fail"}]
puts $report "section summary"
puts $report "paths_inside $inside"
puts $report "unblocked_paths $unblocked"
foreach failure $failures {
  puts $report "failure $failure"
}
puts $report "result $::reset_paths_result"
puts $report "section end"
close $report

# Leave the timer as it was
foreach pin $cased_pins {
  unset_case_analysis $pin
}
set ::sta_preset_clear_arcs_enabled $clear_arcs_enabled
set ::sta_recovery_removal_checks_enabled $recovery_enabled
