-f rtl/irq/irq.f
-f rtl/irq/irq_checkers.f
rtl/lib/ams_sync.sv
formal/sim/ams_irq_latency_checker.sv
formal/sim/ams_irq_latency_bind.sv
dv/unit/irq/tb_irq.sv
