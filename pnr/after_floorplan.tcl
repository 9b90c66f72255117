# Reset pins timed again from placement on
# The constraints written at the end of the floorplan carry the setting of
# before_place.tcl into every later step, so we turn recovery and removal
# checks back on before they are written.
set ::sta_recovery_removal_checks_enabled 1
