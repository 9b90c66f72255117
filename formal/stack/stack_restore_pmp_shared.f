-f formal/stack/stack_restore.f
formal/stack/ams_stack_restore_pmp_shared_env.sv
formal/stack/ams_stack_restore_pmp_shared_env_bind.sv
