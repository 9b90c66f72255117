rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/core/ams_mul.sv
rtl/core/ams_div.sv
rtl/core/ams_mul_checker.sv
rtl/core/ams_div_checker.sv
dv/unit/muldiv/tb_muldiv.sv
dv/cov/ams_muldiv_cover.sv
