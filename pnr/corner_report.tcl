# Layout figures for the summary: cells, area, routing and slack per corner
set ::sta_recovery_removal_checks_enabled 1
set report [open $::env(REPORTS_DIR)/layout_figures.rpt w]
set block [ord::get_db_block]

# Cells, without fillers, taps and antenna diodes
# Hold repair names the buffers it inserts hold1, hold2 and so on.
set cells 0
set cell_area 0
set macros 0
set macro_area 0
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight]}]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[string match CORE* $type] && $type ni {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL}} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set dbu [$block getDbUnitsPerMicron]
set um2 [expr {double($dbu) * $dbu}]
# Die and core, and the share of the core that cells and macros fill
set die [$block getDieArea]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]

puts $report "section floorplan"
puts $report [format "die_width_um %.1f" [expr {double([$die dx]) / $dbu}]]
puts $report [format "die_height_um %.1f" [expr {double([$die dy]) / $dbu}]]
puts $report [format "core_area_um2 %.1f" [expr {$core_area / $um2}]]
puts $report [format "utilization_percent %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

puts $report "section cells"
puts $report "standard_cells $cells"
puts $report [format "standard_cell_area_um2 %.1f" [expr {$cell_area / $um2}]]
puts $report "hold_buffers $hold_buffers"
puts $report "macros $macros"
puts $report [format "macro_area_um2 %.1f" [expr {$macro_area / $um2}]]

# Routing
# A signal net with two or more pins and no wire is unrouted.
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "section routing"
puts $report "routed_nets $routed"
puts $report "unrouted_nets $unrouted"

# Slack per corner, from the extracted parasitics
puts $report "section timing"
foreach corner $::env(CORNERS) {
  puts $report [format "%s setup_ps %.1f" $corner [worst_slack -corner $corner -max]]
  puts $report [format "%s hold_ps %.1f" $corner [worst_slack -corner $corner -min]]
}
puts $report "section end"
close $report

foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 5 -fields {slew cap fanout} \
    > $::env(REPORTS_DIR)/setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 \
    > $::env(REPORTS_DIR)/hold_$corner.rpt
}

source [file join [file dirname [info script]] path_report.tcl]
