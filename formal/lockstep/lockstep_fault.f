-f formal/lockstep/lockstep.f
formal/lockstep/ams_lockstep_fault.sv
