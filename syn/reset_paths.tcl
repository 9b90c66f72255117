# Hart reset path check on the netlist of synthesis, at the slow corner
# Usage: RESET_PATHS_NETLIST=.. RESET_PATHS_REPORT=.. RESET_PATHS_TOP=.. [RESET_PATHS_SDC=..] sta -exit syn/reset_paths.tcl
set netlist $::env(RESET_PATHS_NETLIST)
set reset_paths_report $::env(RESET_PATHS_REPORT)
set top $::env(RESET_PATHS_TOP)
set source_dir [file dirname [file dirname [file normalize [info script]]]]
set sdc $source_dir/syn/ams_top.sdc
if {[info exists ::env(RESET_PATHS_SDC)]} {
  set sdc $::env(RESET_PATHS_SDC)
}

# Libraries of synthesis
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend libs {*}[glob $platform/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend libs {*}[glob $platform/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
lappend libs $platform/fakeram7_2048x39.lib
# The kit's Liberty files have timing groups on output pins, which the timer
# passes over with a warning for each
suppress_msg 1212
foreach lib $libs {
  read_liberty $lib
}

read_verilog $netlist
link_design $top
read_sdc $sdc

source $source_dir/pnr/reset_paths.tcl
exit [expr {$::reset_paths_result eq "pass" ? 0 : 1}]
