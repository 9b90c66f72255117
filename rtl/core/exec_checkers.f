rtl/core/ams_regfile_checker.sv
rtl/core/ams_decoder_checker.sv
