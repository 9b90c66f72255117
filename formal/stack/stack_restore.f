-f rtl/ams.f
formal/common/ams_formal_reset.sv
formal/common/ams_divide_props.sv
formal/common/ams_divide_props_bind.sv
formal/common/ams_fpu_iter_props.sv
formal/common/ams_fpu_iter_props_bind.sv
formal/irq/ams_irq_core_env.sv
formal/irq/ams_irq_core_env_bind.sv
formal/common/ams_stack_frame_pkg.sv
formal/common/ams_stack_restore_track.sv
formal/stack/ams_stack_restore_env.sv
formal/stack/ams_stack_restore_env_bind.sv
formal/stack/ams_stack_restore_props.sv
formal/stack/ams_stack_restore_props_bind.sv
