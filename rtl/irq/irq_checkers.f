rtl/irq/ams_irq_checker.sv
rtl/irq/ams_irq_bind.sv
