rtl/fpu/ams_fpu_checker.sv
rtl/fpu/ams_fpu_bind.sv
