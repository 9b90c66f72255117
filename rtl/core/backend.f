rtl/core/ams_backend_pkg.sv
rtl/core/ams_issue.sv
rtl/core/ams_ex_bypass.sv
rtl/core/ams_wb_commit.sv
rtl/core/ams_backend.sv
