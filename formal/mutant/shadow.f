-f formal/mutant/backend_props.f
formal/mutant/ams_m005_shadow.sv
formal/mutant/ams_m005_shadow_bind.sv
