rtl/core/ams_regfile_checker.sv
rtl/core/ams_decoder_checker.sv
rtl/core/ams_mul_checker.sv
rtl/core/ams_div_checker.sv
