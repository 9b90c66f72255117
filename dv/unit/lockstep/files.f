rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/master/ams_master_pkg.sv
rtl/lockstep/ams_lockstep_pkg.sv
rtl/lockstep/ams_lockstep_in_line.sv
rtl/lockstep/ams_lockstep_out_line.sv
rtl/lockstep/ams_lockstep_compare.sv
rtl/lockstep/ams_lockstep_selftest.sv
rtl/lockstep/ams_lockstep.sv
rtl/lockstep/ams_lockstep_checker.sv
rtl/lockstep/ams_lockstep_bind.sv
dv/unit/lockstep/tb_lockstep.sv
