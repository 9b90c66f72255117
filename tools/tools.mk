# Team tool flow: simulator and synthesis front end
SIM  := tools/sim
ELAB := tools/elab
# Every synthesis runs at high effort: the whole chip, each unit of the
# layout and the chip with the units kept for the port budgets
SYNTH := SYNTH_EFFORT=high gatesyn tools/synth.tcl
SYNTH_CHIP := SYNTH_EFFORT=high gatesyn tools/synth.tcl
# Worst setup slack of a synthesis log, in ps
SYNTH_SLACK := tools/synth_slack

# Layout: the flow scripts run the router in place of openroad
LAYOUT_EXE := $(shell command -v laypnr)
EQUIV := tools/equiv
EQUIV_GATES := tools/equiv_gates
EQUIV_UNITS := tools/equiv_units
