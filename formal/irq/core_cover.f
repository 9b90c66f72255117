-f formal/irq/core.f
formal/irq/ams_irq_core_cover_env.sv
formal/irq/ams_irq_core_cover_env_bind.sv
