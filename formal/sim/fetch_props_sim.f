-f dv/unit/fetch/fetch_sim.f
formal/sim/ams_fetch_order_checker.sv
formal/sim/ams_fetch_order_bind.sv
