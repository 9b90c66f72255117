-f dv/unit/fetch/fetch_sim.f
formal/sim/ams_fetch_order_checker.sv
formal/sim/ams_fetch_order_bind.sv
formal/sim/ams_btic_fresh_checker.sv
formal/sim/ams_btic_fresh_bind.sv
