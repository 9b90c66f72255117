rtl/core/ams_lsu_checker.sv
