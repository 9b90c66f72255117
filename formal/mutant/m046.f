-f rtl/ams.f
formal/common/ams_formal_reset.sv
formal/mutant/ams_stack_m046.sv
formal/mutant/ams_m046_miter.sv
