rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/tcm/ams_secded_pkg.sv
rtl/tcm/ams_secded_syndrome.sv
rtl/tcm/ams_secded_correct.sv
rtl/fetch/ams_fetch_pkg.sv
rtl/fetch/ams_fetch_predecode.sv
rtl/fetch/ams_fetch_queue.sv
rtl/fetch/ams_fetch_aligner.sv
rtl/fetch/ams_fetch_if1.sv
rtl/fetch/ams_btic.sv
rtl/fetch/ams_fetch.sv
rtl/fetch/ams_fetch_checker.sv
rtl/fetch/ams_fetch_bind.sv
rtl/fetch/ams_btic_checker.sv
rtl/fetch/ams_btic_bind.sv
dv/unit/fetch/tb_fetch_pkg.sv
dv/unit/fetch/tb_fetch.sv
dv/cov/ams_fetch_cover.sv
