-f rtl/irq/irq.f
-f rtl/irq/irq_checkers.f
rtl/lib/ams_sync.sv
dv/unit/irq/tb_irq.sv
dv/cov/ams_irq_cover.sv
