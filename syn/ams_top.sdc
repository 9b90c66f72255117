# Amidships-MCU timing constraints: one core clock at 400 MHz
set clock_period 2500

# A unit without clk_i (the PMP check) is timed against the clock as a virtual one
create_clock -name core_clk -period $clock_period [get_ports -quiet clk_i]

# Hold is checked with less uncertainty than setup
# A hold check compares one clock edge with itself, so jitter cancels, and
# after clock tree synthesis the skew is in the propagated clock.
set setup_uncertainty 50
set hold_uncertainty 20
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clk]

# Port budgets as shares of the period
# The AXI interconnect and the debug module run on clk_i and take 60 % of the
# cycle outside the chip, which leaves us 40 % on each chip port. The 5 %
# minimum stands for their fastest flop and wire. The interrupt lines are
# asynchronous and reach only the first flop of their synchronizers. They
# keep the chip budget, which bounds the wire to that flop, because a false
# path on them left the whole chip 172 ps slower out of synthesis.
set chip_share_max 0.6
set chip_share_min 0.05
set unit_share_min 0.05

# Unit ports that are chip pins without a register between. The back end's
# ecc_uncorrectable_o is registered in ams_top, and so are the interrupt
# lines, whose synchronizers sit there, so both are unit ports. Only the
# whole chip has both bus ports.
set chip_port_names {s_axi_* m_axi_* dbg_* boot_addr_i* hart_id_i* sleep_o*}
set whole_chip [expr {[llength [get_ports -quiet {s_axi_awvalid_i m_axi_awvalid_o}]] == 2}]

set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk_i rst_ni core_rst_ni}]]
set data_outputs [all_outputs]
if {$whole_chip} {
  set chip_inputs $data_inputs
  set chip_outputs $data_outputs
  set unit_inputs {}
  set unit_outputs {}
} else {
  set chip_ports [get_ports -quiet $chip_port_names]
  set chip_inputs {}
  set unit_inputs {}
  foreach port $data_inputs {
    if {[lsearch -exact $chip_ports $port] >= 0} {
      lappend chip_inputs $port
    } else {
      lappend unit_inputs $port
    }
  }
  set chip_outputs {}
  set unit_outputs {}
  foreach port $data_outputs {
    if {[lsearch -exact $chip_ports $port] >= 0} {
      lappend chip_outputs $port
    } else {
      lappend unit_outputs $port
    }
  }
}

# Chip ports
array set port_max_delay {}
foreach {ports kind} [list $chip_inputs input $chip_outputs output] {
  if {[llength $ports] == 0} {
    continue
  }
  set_${kind}_delay -max [expr {$clock_period * $chip_share_max}] -clock core_clk $ports
  set_${kind}_delay -min [expr {$clock_period * $chip_share_min}] -clock core_clk $ports
  foreach port $ports {
    set port_max_delay([get_full_name $port]) [expr {$clock_period * $chip_share_max}]
  }
}

# Ports between units
# Each bit is due at the time that unit_budgets.sdc gives from the whole
# chip's timing. The unit that reads it takes that time as its input delay
# and the unit that drives it the rest of the cycle, less the setup
# uncertainty, as its output delay, so the two sides of a path between units
# add up to one cycle. A bit that the file leaves out has no timed path in
# the whole chip (a constant, or an output that nothing reads, such as the
# commit trace) and gets no maximum delay. DESIGN_NAME names the unit, as in
# the layout flow, and UNIT_BUDGETS the budget file where the flow reads a
# copy of this one.
set unit_default_due [expr {$clock_period * 0.5}]

# Clock edge of the ports between units
# One balanced tree feeds every unit of the chip, so the flop on the far
# side of a port sees the edge when this unit's own flops do. The port
# delays therefore count from the clock at one flop of this unit (the first
# by name), which after clock tree synthesis follows the unit's own tree at
# each corner and before it is the ideal edge. The same rule on both sides
# keeps a path between units at one cycle. Macros are not chosen, because
# the tree may reach their clock pins at other times than the flops. Chip
# ports still count from clk_i, since their other side is off the chip.
set unit_edge {}
if {!$whole_chip && [llength [get_ports -quiet clk_i]] > 0} {
  set flop_clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![string match fakeram* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend flop_clock_pins [get_full_name $pin]
    }
  }
  if {[llength $flop_clock_pins] > 0} {
    set unit_edge [list -reference_pin [get_pins [lindex [lsort $flop_clock_pins] 0]]]
  }
}

if {!$whole_chip && ([llength $unit_inputs] > 0 || [llength $unit_outputs] > 0)} {
  if {[info exists ::env(UNIT_BUDGETS)]} {
    source $::env(UNIT_BUDGETS)
  } else {
    source [file join [file dirname [info script]] unit_budgets.sdc]
  }
  set unit_name $::env(DESIGN_NAME)
  if {![info exists unit_due($unit_name)]} {
    error "ams_top.sdc: no port budgets for $unit_name in unit_budgets.sdc"
  }
  array set port_due {}
  foreach {direction name time} $unit_due($unit_name) {
    set port_due($name) $time
  }

  foreach port $unit_inputs {
    set name [get_full_name $port]
    if {[info exists port_due($name)]} {
      set_input_delay -max $port_due($name) -clock core_clk {*}$unit_edge $port
      set port_max_delay($name) $port_due($name)
    }
  }
  foreach port $unit_outputs {
    set name [get_full_name $port]
    if {[info exists port_due($name)]} {
      set delay [expr {$clock_period - $setup_uncertainty - $port_due($name)}]
      set_output_delay -max $delay -clock core_clk {*}$unit_edge $port
      set port_max_delay($name) $delay
    }
  }
  foreach {ports kind} [list $unit_inputs input $unit_outputs output] {
    if {[llength $ports] > 0} {
      set_${kind}_delay -min [expr {$clock_period * $unit_share_min}] -clock core_clk {*}$unit_edge $ports
    }
  }

  if {![info exists unit_window($unit_name)] || ![info exists unit_chip_due($unit_name)]} {
    error "ams_top.sdc: no windows or chip pin times for $unit_name in unit_budgets.sdc"
  }
  array set port_object {}
  foreach port [concat [all_inputs] [all_outputs]] {
    set port_object([get_full_name $port]) $port
  }

  # Chip pins that pass a gate of the top
  # An output named as a chip pin that reaches another chip pin through a
  # gate of the top (dbg_halted_o to dbg_running_o) is due early enough to
  # leave that gate its delay, as the budget file gives.
  foreach {name time} $unit_chip_due($unit_name) {
    set delay [expr {$clock_period - $setup_uncertainty - $time}]
    set_output_delay -max $delay -clock core_clk $port_object($name)
    set port_max_delay($name) $delay
  }

  # Paths straight through the unit
  # Timing exception: a path from an input to an output with no flop of the
  # unit between gets the window that unit_budgets.sdc takes from one path
  # of the whole chip, because the due times of its two ports come from
  # different paths and can leave less room than that path has, or none.
  # The budget script checks that every path of the chip still fits the
  # cycle with these windows. The window is timed on a virtual clock of its
  # own with the same port delays, since the port delays on core_clk carry
  # the clock latency of the reference flop into the arrival while a
  # maximum delay does not add it to the required time. The ports keep
  # their delays on core_clk for every other path, and the two clocks are
  # never timed against each other.
  set window_ports {}
  foreach {input output window} $unit_window($unit_name) {
    if {![info exists port_max_delay($input)] || ![info exists port_max_delay($output)]
        || ![info exists port_object($input)] || ![info exists port_object($output)]} {
      error "ams_top.sdc: window from $input to $output of $unit_name without both port delays"
    }
    lappend window_ports $input input $output output
  }
  if {[llength $window_ports] > 0} {
    create_clock -name window_clk -period $clock_period
    set_false_path -from [get_clocks window_clk] -to [get_clocks core_clk]
    set_false_path -from [get_clocks core_clk] -to [get_clocks window_clk]
    foreach {name kind} [lsort -unique -stride 2 $window_ports] {
      set_${kind}_delay -max $port_max_delay($name) -clock window_clk -add_delay $port_object($name)
    }
    foreach {input output window} $unit_window($unit_name) {
      set_false_path -from [get_clocks core_clk] -through $port_object($input) -to $port_object($output)
      set_max_delay [expr {$window + $port_max_delay($input) + $port_max_delay($output)}] -ignore_clock_latency \
        -from [get_clocks window_clk] -through $port_object($input) -to $port_object($output)
    }
  }
}

# Resets
# The chip's rst_ni and core_rst_ni reach only the reset control, which
# takes rst_ni to the clear pins of a reset synchronizer and core_rst_ni to
# the data pin of a two-flop synchronizer. Their edges bear no relation to
# clk_i, so no path from them is timed. Inside the chip a unit's rst_ni
# comes from a synchronizer flop, and its release is timed like data.
if {[llength [get_ports -quiet core_rst_ni]] > 0} {
  set_false_path -from [get_ports {rst_ni core_rst_ni}]
} elseif {[llength [get_ports -quiet rst_ni]] > 0} {
  set unit_reset [get_ports rst_ni]
  set_input_delay -max $unit_default_due -clock core_clk {*}$unit_edge $unit_reset
  set_input_delay -min [expr {$clock_period * $unit_share_min}] -clock core_clk {*}$unit_edge $unit_reset
}
