-f rtl/ams.f
formal/common/ams_formal_reset.sv
formal/common/ams_stack_frame_pkg.sv
formal/common/ams_stack_frame_track.sv
formal/stack/ams_stack_frame_pmp_equal_props.sv
formal/stack/ams_stack_frame_pmp_equal_props_bind.sv
