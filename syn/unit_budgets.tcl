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

set reset_ports {rst_ni sys_rst_no hart_rst_no hart_rst_ni checker_rst_no}

proc is_timed {value} {
  expr {[string is double -strict $value] && abs($value) < 1e6}
}

# Paths through each unit, from the unit alone
# Every module that stands for a unit (ams_pmp$3 as well as ams_pmp) is timed
# on its own, with each output due at the edge. With no input delay only its
# flops launch, which shows the outputs that a flop reaches. With every input
# at the edge, an input whose paths to the outputs are cut still reaches a
# flop, and the arrival at an output on a path from one input alone is the
# delay of the unit between the two.
proc time_module {module file period reset_ports} {
  read_verilog $file
  link_design $module
  set_units -time ps
  set clock_ports [get_ports -quiet clk_i]
  if {[llength $clock_ports] > 0} {
    create_clock -name module_clk -period $period $clock_ports
  } else {
    create_clock -name module_clk -period $period
  }
  set inputs {}
  foreach port [all_inputs] {
    if {[get_full_name $port] ni [concat clk_i $reset_ports]} {
      lappend inputs $port
    }
  }
  set outputs {}
  foreach port [all_outputs] {
    if {[get_full_name $port] ni $reset_ports} {
      lappend outputs $port
    }
  }
  set result [dict create launched {} captured {} through {}]
  if {[llength $outputs] > 0} {
    set_output_delay 0 -clock module_clk $outputs
    foreach port $outputs {
      if {[is_timed [get_property $port slack_max]]} {
        dict lappend result launched [get_full_name $port]
      }
    }
  }
  if {[llength $inputs] == 0} {
    return $result
  }
  set_input_delay 0 -clock module_clk $inputs

  # Inputs that reach a flop or a macro
  if {[llength $outputs] > 0} {
    set_false_path -to $outputs
  }
  foreach port $inputs {
    if {[is_timed [get_property $port slack_max]]} {
      dict lappend result captured [get_full_name $port]
    }
  }
  if {[llength $outputs] == 0} {
    return $result
  }
  unset_path_exceptions -to $outputs

  # Inputs that reach an output, and the delay to each output
  set endpoints [all_registers -data_pins]
  if {[llength $endpoints] > 0} {
    set_false_path -to $endpoints
  }
  set candidates {}
  foreach port $inputs {
    if {[is_timed [get_property $port slack_max]]} {
      lappend candidates $port
    }
  }
  foreach port $candidates {
    set ends [find_timing_paths -from $port -to $outputs -path_delay max \
      -group_path_count [llength $outputs] -endpoint_path_count 1]
    foreach end $ends {
      set output [get_property [get_property $end endpoint] full_name]
      set delay [sta::time_sta_ui [$end data_arrival_time]]
      dict lappend result through [list [get_full_name $port] $output $delay]
    }
  }
  return $result
}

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
array set place_arrival {}
array set place_required {}
array set place_variant {}
foreach {cell module} $places {
  set cell_name [get_full_name $cell]
  set place_variant($cell_name) [get_property $cell ref_name]
  set prefix "$cell_name/"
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
      set place_arrival([list $cell_name $direction $port]) $chip_input_due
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
      set place_arrival([list $cell_name $direction $port]) $arrival
      set place_required([list $cell_name $direction $port]) [expr {$arrival + $slack}]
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

# Gates of the top between the units
# A path between units may pass gates of ams_top and ams_core, which have no
# layout of their own. For every unit input, flop of the top and chip output
# we find what feeds it through such gates: unit outputs, chip inputs and
# flops of the top. The gates count with their delay in this netlist, taken
# as the difference of the latest arrivals at their two ends, which is never
# less than their delay on any one path.
proc pin_arrival {pin} {
  expr {max([get_property $pin arrival_max_rise], [get_property $pin arrival_max_fall])}
}

array set top_register {}
foreach cell [all_registers -cells] {
  if {[string first / [get_full_name $cell]] < 0} {
    set top_register([get_full_name $cell]) 1
  }
}

array set net_sources_seen {}
proc net_sources {net} {
  global net_sources_seen top_register chip_input_due
  set name [get_full_name $net]
  if {[info exists net_sources_seen($name)]} {
    return $net_sources_seen($name)
  }
  set net_sources_seen($name) {}
  set sources {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    if {[get_property $pin is_hierarchical]} {
      lassign [net_driver [[$pin term] net]] kind object
      if {$kind eq "port"} {
        lappend sources [list out [get_full_name $pin] $chip_input_due]
      } elseif {$kind eq "pin" && [is_timed [pin_arrival $object]]} {
        lappend sources [list out [get_full_name $pin] [pin_arrival $object]]
      }
      continue
    }
    set instance [$pin instance]
    if {[info exists top_register([get_full_name $instance])]} {
      if {[is_timed [pin_arrival $pin]]} {
        lappend sources [list flop [get_full_name $pin] [pin_arrival $pin]]
      }
      continue
    }
    foreach input [get_pins -of_objects $instance] {
      if {[get_property $input direction] eq "input" && [$input net] ne "NULL"} {
        lappend sources {*}[net_sources [$input net]]
      }
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] eq "input" && [get_full_name $port] ni {clk_i rst_ni core_rst_ni}} {
      lappend sources [list chip [get_full_name $port] $chip_input_due]
    }
  }
  set net_sources_seen($name) [lsort -unique $sources]
}

array set place_sources {}
foreach {cell module} $places {
  set cell_name [get_full_name $cell]
  foreach pin [get_pins -of_objects $cell] {
    set port [lindex [split [get_full_name $pin] /] end]
    if {[get_property $pin direction] eq "input" && [info exists place_arrival([list $cell_name input $port])]} {
      set place_sources([list $cell_name $port]) [net_sources [$pin net]]
    }
  }
}

# Ends of paths in the top: its flops and the chip outputs, each with its
# arrival and the time that the capture takes from the cycle
set top_ends {}
foreach pin [all_registers -data_pins] {
  set pin_name [get_full_name $pin]
  if {![info exists top_register([file dirname $pin_name])]} {
    continue
  }
  set arrival [pin_arrival $pin]
  set slack [get_property $pin slack_max]
  if {[is_timed $arrival] && [is_timed $slack]} {
    lappend top_ends [list $pin_name [net_sources [$pin net]] $arrival [expr {$cycle - $arrival - $slack}]]
  }
}
foreach port [all_outputs] {
  set net [get_nets -quiet [get_full_name $port]]
  if {[llength $net] == 0} {
    continue
  }
  lassign [net_driver $net] kind object
  if {$kind eq "port"} {
    set arrival $chip_input_due
  } elseif {$kind eq "pin" && [is_timed [pin_arrival $object]]} {
    set arrival [pin_arrival $object]
  } else {
    continue
  }
  lappend top_ends [list [get_full_name $port] [net_sources $net] $arrival [expr {$clock_period * $chip_share_max}]]
}
puts "unit_budgets: [array size place_sources] unit inputs and [llength $top_ends] ends in the top traced through its gates"

# Names of the places, which outlive the chip's design below
set place_list {}
foreach {cell module} $places {
  lappend place_list [get_full_name $cell] $module
}
# Each unit module goes to a file of its own, because the netlist is gone
# once a design is linked.
set module_dir [file join [file dirname $netlist] unit_modules]
file mkdir $module_dir
set unit_modules {}
set fh [open $netlist r]
set module_file ""
while {[gets $fh line] >= 0} {
  if {[regexp {^module\s+\\?([^\s(]+)} $line -> name]} {
    regsub {\$[0-9]+$} $name "" base
    if {$base in $units} {
      lappend unit_modules $name
      set module_file [open [file join $module_dir $name.v] w]
    }
  }
  if {$module_file ne ""} {
    puts $module_file $line
    if {[string match endmodule* $line]} {
      close $module_file
      set module_file ""
    }
  }
}
close $fh

array set module_paths {}
foreach module $unit_modules {
  set start [clock seconds]
  set module_paths($module) [time_module $module [file join $module_dir $module.v] $clock_period $reset_ports]
  puts [format "unit_budgets: %s alone: %d outputs from a flop, %d inputs to a flop, %d paths through, %d s" \
    $module [llength [dict get $module_paths($module) launched]] \
    [llength [dict get $module_paths($module) captured]] \
    [llength [dict get $module_paths($module) through]] [expr {[clock seconds] - $start}]]
}

# Due times as written
# Inputs are rounded up and outputs down to the tenth of a picosecond that
# the file holds, so the rounding never adds to a path.
foreach key [array names due] {
  if {[lindex $key 1] eq "input"} {
    set due($key) [expr {ceil($due($key) * 10.0) / 10.0}]
  } else {
    set due($key) [expr {floor($due($key) * 10.0) / 10.0}]
  }
}

# Windows of the paths through a unit
# A path from an input of a unit to an output with no flop of the unit
# between takes its window from one path of the whole chip, the worst
# through that input and that output. That path reaches the input at a,
# spends the delay d of the unit alone, and has the slack s = r - a - d for
# the required time r at the output. The rule above puts its input and its
# output at the due times that it gives for a and a + d on this one path,
# so the window between them is d (1 + T / (T - s)) / 2. A unit with
# several places takes the narrowest window of any place.
array set window_all {}
foreach {cell_name module} $place_list {
  foreach path [dict get $module_paths($place_variant($cell_name)) through] {
    lassign $path input output delay
    set input_key [list $cell_name input $input]
    set output_key [list $cell_name output $output]
    if {![info exists place_arrival($input_key)] || ![info exists place_required($output_key)]} {
      continue
    }
    set slack [expr {$place_required($output_key) - $place_arrival($input_key) - $delay}]
    set time [expr {$delay * (1.0 + $cycle / ($cycle - $slack)) / 2.0}]
    set time [expr {floor($time * 10.0) / 10.0}]
    set key [list $module $input $output]
    if {![info exists window_all($key)] || $time < $window_all($key)} {
      set window_all($key) $time
    }
  }
}

# Budgets of the pieces of a path
# These are the times that each unit layout gets: from the edge to an
# output, from an input to the end of the cycle, and from an input to an
# output, by the window or else by the two port delays.
proc chip_port {name} {
  global chip_port_names
  foreach pattern $chip_port_names {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

proc input_delay {module port} {
  global due chip_input_due
  if {[chip_port $port]} {
    return $chip_input_due
  }
  if {[info exists due([list $module input $port])]} {
    return $due([list $module input $port])
  }
  return ""
}

array set chip_due {}
proc output_budget {module port} {
  global due chip_due chip_input_due cycle
  if {[info exists chip_due([list $module $port])]} {
    return $chip_due([list $module $port])
  }
  if {[chip_port $port]} {
    return [expr {$cycle - $chip_input_due}]
  }
  if {[info exists due([list $module output $port])]} {
    return $due([list $module output $port])
  }
  return ""
}

# A window that is no wider than the two port delays leave needs no
# constraint of its own, and the path keeps the port delays.
proc choose_windows {} {
  global window_all window
  array unset window
  array set window {}
  foreach key [array names window_all] {
    lassign $key module input output
    set delay [input_delay $module $input]
    set budget [output_budget $module $output]
    if {$delay eq "" || $budget eq "" || $window_all($key) > $budget - $delay} {
      set window($key) $window_all($key)
    }
  }
}

proc find_through {} {
  global place_list module_paths place_variant window place_through
  array unset place_through
  array set place_through {}
  foreach {cell_name module} $place_list {
    foreach path [dict get $module_paths($place_variant($cell_name)) through] {
      lassign $path input output
      if {[info exists window([list $module $input $output])]} {
        set time $window([list $module $input $output])
      } else {
        set delay [input_delay $module $input]
        set budget [output_budget $module $output]
        if {$delay eq "" || $budget eq ""} {
          continue
        }
        set time [expr {$budget - $delay}]
      }
      lappend place_through([list $cell_name $output]) [list $input $time]
    }
  }
}

# Path sums
# Every timed path of the whole chip is cut at the unit ports into pieces,
# and the budgets of its pieces and the delay of the gates of the top between
# them must add up to no more than T. We find the largest sum by walking back
# from every end, keeping for each unit port the largest sum of the paths
# that reach it, once for every sequence of unit places that they cross.
array set place_unit {}
foreach {cell_name module} $place_list {
  set place_unit($cell_name) $module
}

proc merge_sums {sums_name sequence value path} {
  upvar $sums_name sums
  if {![dict exists $sums $sequence] || $value > [lindex [dict get $sums $sequence] 0]} {
    dict set sums $sequence [list $value $path]
  }
}

proc source_sums {source arrival} {
  lassign $source kind name source_arrival
  set gates [expr {max(0.0, $arrival - $source_arrival)}]
  if {$kind eq "chip"} {
    return [dict create chip [list [expr {$source_arrival + $gates}] [list $name]]]
  }
  if {$kind eq "flop"} {
    return [dict create top [list [expr {$source_arrival + $gates}] [list $name]]]
  }
  set cell_name [file dirname $name]
  set sums {}
  dict for {sequence entry} [port_sum output $cell_name [file tail $name]] {
    lassign $entry value path
    merge_sums sums $sequence [expr {$value + $gates}] $path
  }
  return $sums
}

proc port_sum {direction cell_name port} {
  global port_sums place_unit place_variant module_paths place_through place_sources place_arrival
  set key [list $direction $cell_name $port]
  if {[info exists port_sums($key)]} {
    if {$port_sums($key) eq "busy"} {
      error "unit_budgets: a loop through $cell_name/$port"
    }
    return $port_sums($key)
  }
  set port_sums($key) busy
  set module $place_unit($cell_name)
  set sums {}
  if {$direction eq "output"} {
    set budget [output_budget $module $port]
    if {$budget ne "" && $port in [dict get $module_paths($place_variant($cell_name)) launched]} {
      merge_sums sums [list $cell_name] $budget [list "$cell_name/$port"]
    }
    if {[info exists place_through([list $cell_name $port])]} {
      foreach through $place_through([list $cell_name $port]) {
        lassign $through input time
        dict for {sequence entry} [port_sum input $cell_name $input] {
          lassign $entry value path
          merge_sums sums [concat $sequence [list $cell_name]] [expr {$value + $time}] \
            [concat $path [list "$cell_name/$port"]]
        }
      }
    }
  } elseif {[info exists place_sources([list $cell_name $port])]} {
    set arrival $place_arrival([list $cell_name input $port])
    foreach source $place_sources([list $cell_name $port]) {
      dict for {sequence entry} [source_sums $source $arrival] {
        lassign $entry value path
        merge_sums sums $sequence $value [concat $path [list "$cell_name/$port"]]
      }
    }
  }
  set port_sums($key) $sums
}

array set chain {}
proc end_path {sequence value path} {
  global chain
  if {![info exists chain($sequence)] || $value > [lindex $chain($sequence) 0]} {
    set chain($sequence) [list $value $path]
  }
}

proc find_sums {} {
  global place_sources place_unit module_paths place_variant top_ends cycle chain port_sums ends
  array unset port_sums
  array set port_sums {}
  array unset chain
  array set chain {}
  set ends 0
  foreach key [array names place_sources] {
    lassign $key cell_name port
    set module $place_unit($cell_name)
    set delay [input_delay $module $port]
    if {$delay eq "" || $port ni [dict get $module_paths($place_variant($cell_name)) captured]} {
      continue
    }
    incr ends
    dict for {sequence entry} [port_sum input $cell_name $port] {
      lassign $entry value path
      end_path [concat $sequence [list $cell_name]] [expr {$value + $cycle - $delay}] $path
    }
  }
  foreach end $top_ends {
    lassign $end name sources arrival capture
    incr ends
    foreach source $sources {
      dict for {sequence entry} [source_sums $source $arrival] {
        lassign $entry value path
        end_path [concat $sequence [list top]] [expr {$value + $capture}] [concat $path [list $name]]
      }
    }
  }
}

# Due times that the pieces around them need
# A unit output may be due later than the rule gives a reader of it: a
# chip pin gets 40 % of the period, and a path through a unit its window.
# The reader's input is then due when the latest path in front of it may
# arrive, which takes that time from the reader. A unit output that is a
# chip pin but reaches another chip pin through a gate of the top is due
# early enough to leave that gate its delay. The windows and sums are
# found again until no due time moves.
array set window {}
array set place_through {}
array set port_sums {}
array set rule_due {}
array set moved_by {}
array set chain {}
set ends 0
set passes 0
while 1 {
  incr passes
  choose_windows
  find_through
  find_sums
  set moved 0
  foreach key [array names port_sums [list input * *]] {
    lassign $key direction cell_name port
    set module $place_unit($cell_name)
    set due_key [list $module input $port]
    if {[chip_port $port] || ![info exists due($due_key)]} {
      continue
    }
    dict for {sequence entry} $port_sums($key) {
      set value [expr {ceil([lindex $entry 0] * 10.0) / 10.0}]
      if {$value > $due($due_key) + 1e-6} {
        if {![info exists rule_due($due_key)]} {
          set rule_due($due_key) $due($due_key)
        }
        set due($due_key) $value
        set moved_by($due_key) [list [expr {$value - $rule_due($due_key)}] [lindex $entry 1]]
        incr moved
      }
    }
  }
  foreach end $top_ends {
    lassign $end name sources arrival capture
    foreach source $sources {
      lassign $source kind source_name source_arrival
      set port [file tail $source_name]
      if {$kind ne "out" || ![chip_port $port]} {
        continue
      }
      set module $place_unit([file dirname $source_name])
      set time [expr {$cycle - $capture - max(0.0, $arrival - $source_arrival)}]
      set time [expr {floor($time * 10.0) / 10.0}]
      if {[output_budget $module $port] > $time + 1e-6} {
        set chip_due([list $module $port]) $time
        incr moved
      }
    }
  }
  puts "unit_budgets: pass $passes of the path sums moved $moved due times"
  if {$moved == 0} {
    break
  }
  if {$passes == 10} {
    error "unit_budgets: input due times still move after $passes passes"
  }
}
foreach module $units {
  puts "unit_budgets: $module has [llength [array names window [list $module * *]]] windows for paths through it"
}
set largest [lrange [lsort -real -decreasing -index 1 [lmap key [array names moved_by] {
  list $key [lindex $moved_by($key) 0] [lindex $moved_by($key) 1]
}]] 0 9]
foreach entry $largest {
  lassign $entry key amount path
  puts [format "unit_budgets: %s %s due %.1f ps later than the rule gives, after %s" [lindex $key 0] \
    [lindex $key 2] $amount [join $path " -> "]]
}

if {[array size chain] == 0} {
  error "unit_budgets: no path between units found"
}

# Paths through three or more units, and the worst sum
# The list names the units in order, with the worst path of any places.
set worst {}
set over 0
array set by_units {}
foreach sequence [array names chain] {
  lassign $chain($sequence) value path
  if {$worst eq "" || $value > [lindex $worst 0]} {
    set worst [list $value $path]
  }
  if {$value > $cycle + 1e-6} {
    puts [format "unit_budgets: path sum %.1f ps over %.1f ps: %s" $value $cycle [join $path " -> "]]
    incr over
  }
  set modules {}
  foreach place $sequence {
    if {[info exists place_unit($place)]} {
      lappend modules $place_unit($place)
    }
  }
  if {[llength $modules] >= 3} {
    if {![info exists by_units($modules)] || $value > [lindex $by_units($modules) 0]} {
      set by_units($modules) [list $value $path]
    }
  }
}
set chains_file [open [file join [file dirname $out_file] unit_chains.txt] w]
puts $chains_file "# Generated by syn/unit_budgets.tcl (make pnr-budgets): every sequence of units"
puts $chains_file "# that a path of the whole chip crosses in one cycle, three or more, with"
puts $chains_file "# the largest sum of budgets in ps and the unit ports of that path."
foreach modules [lsort [array names by_units]] {
  lassign $by_units($modules) value path
  puts $chains_file [format "%s\t%.1f\t%s" [join $modules " > "] $value [join $path " -> "]]
}
close $chains_file
puts "unit_budgets: [array size by_units] sequences of three or more units, listed in unit_chains.txt"
puts [format "unit_budgets: worst path sum %.1f ps of %.1f ps, over %d ends and %d sequences of places: %s" \
  [lindex $worst 0] $cycle $ends [array size chain] [join [lindex $worst 1] " -> "]]
if {$over > 0} {
  error "unit_budgets: $over unit sequences have a path whose budgets add up to more than $cycle ps"
}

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

puts $out ""
puts $out "# Due times of unit outputs named as chip pins that reach another chip pin"
puts $out "# through a gate of the top."
foreach module $units {
  puts $out ""
  puts $out "set unit_chip_due($module) {"
  foreach key [lsort -dictionary [array names chip_due [list $module *]]] {
    puts $out [format "  %-40s %8.1f" [list [lindex $key 1]] $chip_due($key)]
  }
  puts $out "}"
}

puts $out ""
puts $out "# Window in ps of each path from an input straight to an output of a unit."
foreach module $units {
  puts $out ""
  puts $out "set unit_window($module) {"
  foreach key [lsort -dictionary [array names window [list $module * *]]] {
    lassign $key name input output
    puts $out [format "  %-32s %-32s %8.1f" [list $input] [list $output] $window($key)]
  }
  puts $out "}"
}
close $out
