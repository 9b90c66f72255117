-f rtl/ams_sim.f
formal/sim/ams_fpu_latency_checker.sv
formal/sim/ams_fpu_latency_bind.sv
formal/sim/tb_fpu_latency_sva.sv
