# Data pins only before placement
# The reset nets are not buffered until placement, so recovery and removal
# checks on them would only steer repair the wrong way. after_floorplan.tcl
# turns them on again for the later steps.
set ::sta_recovery_removal_checks_enabled 0
