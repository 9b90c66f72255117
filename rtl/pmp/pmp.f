rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/pmp/ams_pmp.sv
