# Team tool flow: simulator and synthesis front end
SIM  := tools/sim
ELAB := tools/elab
