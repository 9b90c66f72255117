-f rtl/ams.f
formal/common/ams_formal_reset.sv
formal/common/ams_divide_props.sv
formal/common/ams_divide_props_bind.sv
formal/common/ams_fpu_iter_props.sv
formal/mutant/ams_backend_fpu_env.sv
formal/mutant/ams_backend_fpu_env_bind.sv
formal/stack/ams_stack_off_env.sv
formal/stack/ams_stack_off_backend_bind.sv
