-f formal/stack/stack_save.f
formal/stack/ams_stack_frame_pmp_shared_env.sv
formal/stack/ams_stack_frame_pmp_shared_env_bind.sv
