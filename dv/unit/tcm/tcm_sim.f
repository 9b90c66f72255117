-f rtl/tcm/tcm.f
rtl/tcm/ams_itcm_checker.sv
rtl/tcm/ams_dtcm_checker.sv
rtl/tcm/ams_tcm_scrub_checker.sv
rtl/tcm/ams_itcm_bind.sv
rtl/tcm/ams_dtcm_bind.sv
rtl/tcm/ams_tcm_scrub_bind.sv
dv/unit/tcm/tcm_tb_pkg.sv
dv/unit/tcm/tb_tcm.sv
dv/cov/ams_tcm_cover.sv
