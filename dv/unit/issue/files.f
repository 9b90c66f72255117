rtl/pkg/ams_pkg.sv
rtl/core/ams_backend_pkg.sv
rtl/core/ams_issue.sv
dv/unit/issue/tb_issue.sv
