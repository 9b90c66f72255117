rtl/fpu/ams_fpu_pkg.sv
rtl/fpu/ams_fpu_lzc.sv
rtl/fpu/ams_fpu_unpack.sv
rtl/fpu/ams_fpu_normalize.sv
rtl/fpu/ams_fpu_mul_tree.sv
rtl/fpu/ams_fpu_align.sv
rtl/fpu/ams_fpu_special.sv
rtl/fpu/ams_fpu_add.sv
rtl/fpu/ams_fpu_to_int.sv
rtl/fpu/ams_fpu_round.sv
rtl/fpu/ams_fpu_compare.sv
rtl/fpu/ams_fpu_divsqrt.sv
rtl/fpu/ams_fpu.sv
