rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/master/ams_master_pkg.sv
rtl/lockstep/ams_lockstep_pkg.sv
rtl/lockstep/ams_lockstep_in_line.sv
rtl/lockstep/ams_lockstep_out_line.sv
rtl/lockstep/ams_lockstep_compare.sv
rtl/lockstep/ams_lockstep_selftest.sv
rtl/lockstep/ams_lockstep.sv
formal/common/ams_formal_reset.sv
formal/lockstep/ams_lockstep_ref_pkg.sv
formal/lockstep/ams_lockstep_shadow.sv
formal/lockstep/ams_lockstep_props.sv
formal/lockstep/ams_lockstep_props_bind.sv
formal/lockstep/ams_lockstep_narrow.sv
