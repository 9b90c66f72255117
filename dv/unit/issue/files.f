rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/core/ams_backend_pkg.sv
rtl/core/ams_issue.sv
rtl/core/ams_issue_checker.sv
rtl/core/ams_issue_bind.sv
dv/unit/issue/tb_issue.sv
dv/cov/ams_issue_cover.sv
