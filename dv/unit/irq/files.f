-f rtl/irq/irq.f
-f rtl/irq/irq_checkers.f
dv/unit/irq/tb_irq.sv
