-f dv/unit/fetch/fetch_sim.f
formal/sim/ams_fetch_order_checker.sv
formal/sim/ams_fetch_order_bind.sv
formal/common/ams_btic_line_pkg.sv
formal/sim/ams_btic_line_checker.sv
formal/sim/ams_btic_line_bind.sv
