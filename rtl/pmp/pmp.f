rtl/pkg/ams_pkg.sv
rtl/pmp/ams_pmp.sv
