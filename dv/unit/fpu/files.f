-f rtl/fpu/fpu.f
-f rtl/fpu/fpu_checkers.f
rtl/fpu/ams_fpu_divsqrt_checker.sv
rtl/fpu/ams_fpu_divsqrt_bind.sv
dv/unit/fpu/tb_fpu.sv
dv/cov/ams_fpu_cover.sv
