-f rtl/pmp/pmp.f
rtl/pmp/ams_pmp_checker.sv
rtl/pmp/ams_pmp_bind.sv
