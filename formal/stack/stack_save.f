-f formal/stack/stack_prove.f
formal/stack/ams_stack_save_env.sv
formal/stack/ams_stack_save_env_bind.sv
