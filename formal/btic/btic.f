rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/fetch/ams_fetch_pkg.sv
rtl/fetch/ams_btic.sv
formal/common/ams_formal_reset.sv
formal/btic/ams_btic_props.sv
formal/btic/ams_btic_props_bind.sv
