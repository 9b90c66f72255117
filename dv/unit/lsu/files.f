rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/tcm/ams_secded_pkg.sv
rtl/tcm/ams_secded_enc.sv
rtl/tcm/ams_secded_syndrome.sv
rtl/tcm/ams_secded_correct.sv
rtl/tcm/ams_secded_dec.sv
-f rtl/core/lsucsr.f
-f rtl/core/lsucsr_checkers.f
dv/unit/lsu/tb_lsu.sv
dv/cov/ams_lsu_cover.sv
