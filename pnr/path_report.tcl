# Worst setup path into the places that missed in the unit layouts
# Recovery checks are left out, so each line is the worst data path.
set recovery_checks $::sta_recovery_removal_checks_enabled
set ::sta_recovery_removal_checks_enabled 0
set path_ends [dict create \
  fetch_queue_entry [get_cells -quiet {*u_fetch.u_queue.entry_q*}] \
  backend_held_store_word [get_cells -quiet {*mem_held_word_q*}] \
  itcm_macro_address [get_pins -quiet {u_itcm.*u_macro*/addr_in*}]]

set report [open $::env(REPORTS_DIR)/named_paths.rpt w]
foreach corner $::env(CORNERS) {
  dict for {name ends} $path_ends {
    set paths {}
    if {[llength $ends] > 0} {
      set paths [find_timing_paths -corner $corner -path_delay max -to $ends]
    }
    if {[llength $paths] == 0} {
      puts $report "$corner $name none"
      continue
    }
    set path [lindex $paths 0]
    puts $report [format "%s %s %.1f %s %s" $corner $name [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}
close $report
set ::sta_recovery_removal_checks_enabled $recovery_checks
