rtl/core/ams_backend_checker.sv
rtl/core/ams_backend_bind.sv
rtl/core/ams_issue_checker.sv
rtl/core/ams_issue_bind.sv
rtl/core/ams_stack_checker.sv
rtl/core/ams_stack_bind.sv
