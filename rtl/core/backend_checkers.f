rtl/core/ams_backend_checker.sv
rtl/core/ams_backend_bind.sv
