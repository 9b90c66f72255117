-f rtl/ams.f
formal/common/ams_formal_reset.sv
formal/common/ams_divide_props.sv
formal/common/ams_divide_props_bind.sv
