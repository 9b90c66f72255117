rtl/core/ams_alu.sv
rtl/core/ams_branch_cmp.sv
rtl/core/ams_regfile.sv
rtl/core/ams_rvc_expand.sv
rtl/core/ams_decoder.sv
rtl/core/ams_mul.sv
rtl/core/ams_div.sv
