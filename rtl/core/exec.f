rtl/core/ams_alu.sv
rtl/core/ams_branch_cmp.sv
rtl/core/ams_regfile.sv
