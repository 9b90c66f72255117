# Synthesis of the whole design at the ASAP7 slow corner with gatesyn.
# Usage: gatesyn tools/synth.tcl OUT_DIR FILES.f TOP SDC THREADS [STAGES_DIR [KEEP]]
# STAGES_DIR keeps the steps of synthesis for the equivalence check. KEEP
# lists modules that stay in place at their own ports, and the netlist is
# then written with them as modules.
lassign $argv out_dir file_list top sdc threads stages_dir keep
file mkdir $out_dir

set platform $::env(FLOW_HOME)/platforms/asap7
set libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend libs {*}[glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend libs {*}[glob $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
# Macros last, because the first library sets the time unit
lappend libs $platform/lib/NLDM/fakeram7_2048x39.lib

# Every run of the flow takes the higher effort (SYNTH_EFFORT=high from
# tools.mk), because at medium effort the divider's setup path in one of the
# two identical harts came out 61.6 ps short where the other met.
set effort medium
if {[info exists ::env(SYNTH_EFFORT)]} {
  set effort $::env(SYNTH_EFFORT)
}

set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$libs

set sources {}
set fh [open $file_list r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line ne ""} { lappend sources $line }
}
close $fh

set_design_rules -same_polarity
# With SYNTH_KEEP_REGISTERS set, registers that are constant or equal to
# others stay, so that two syntheses of the chip, flat and with the units
# kept, have the same registers under the same names and can be paired
if {[info exists ::env(SYNTH_KEEP_REGISTERS)] && $::env(SYNTH_KEEP_REGISTERS)} {
  set_keep_registers
}
if {$keep ne ""} {
  set_keep_hierarchy -in_place $keep
}
read_rtl -top $top -define SYNTHESIS=1 -ignore_assertions {*}$sources
read_sdc $sdc
# Nets listed in SYNTH_NAMED_NETS keep their names in the netlist, so that
# timing checks on it can find them. gatesyn keeps every net that a
# constraint names, and a path group changes no timing. Names that the
# design lacks (a unit alone) are passed over.
if {[info exists ::env(SYNTH_NAMED_NETS)]} {
  set index 0
  foreach name $::env(SYNTH_NAMED_NETS) {
    set nets [get_nets -quiet $name]
    if {[llength $nets] > 0} {
      group_path -name named_net_[incr index] -through $nets
    }
  }
}
if {$stages_dir ne ""} {
  file mkdir $stages_dir
  synthesize -effort $effort -goal speed -stages $stages_dir
} else {
  synthesize -effort $effort -goal speed
}

report_design_area
report_worst_slack -max
report_tns -max
report_checks -path_count 5 -format full
write_verilog -noattr $out_dir/$top.v
