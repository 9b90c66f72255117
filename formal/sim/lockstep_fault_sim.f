-f formal/sim/lockstep_props_sim.f
formal/lockstep/ams_lockstep_fault.sv
