-f formal/irq/core.f
formal/stack/ams_stack_cover_env.sv
formal/stack/ams_stack_cover_env_bind.sv
