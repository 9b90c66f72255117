rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
-f rtl/core/lsucsr.f
dv/unit/lsu/tb_csr.sv
dv/cov/ams_csr_cover.sv
