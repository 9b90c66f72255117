-f rtl/ams_sim.f
dv/unit/debug/tb_debug.sv
-f dv/cov/cover.f
