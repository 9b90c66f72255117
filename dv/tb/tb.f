+incdir+dv/tb
dv/tb/ams_tb_pkg.sv
dv/tb/ams_tb_axi_responder.sv
dv/tb/ams_tb_dma.sv
dv/tb/ams_tb_irq.sv
dv/tb/ams_tb_debug.sv
dv/tb/ams_tb_error_port.sv
dv/tb/ams_tb_lockstep.sv
dv/tb/ams_tb_core_reset.sv
dv/tb/ams_tb.sv
formal/sim/ams_divide_checker.sv
formal/sim/ams_divide_bind.sv
formal/sim/ams_fpu_latency_checker.sv
formal/sim/ams_fpu_latency_bind.sv
-f dv/cov/cover.f
