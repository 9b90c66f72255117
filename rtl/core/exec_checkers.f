rtl/core/ams_regfile_checker.sv
