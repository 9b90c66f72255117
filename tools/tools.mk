# Team tool flow: simulator and synthesis front end
SIM  := tools/sim
ELAB := tools/elab
SYNTH := gatesyn tools/synth.tcl
