rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/tcm/ams_secded_pkg.sv
rtl/tcm/ams_secded_enc.sv
rtl/tcm/ams_secded_syndrome.sv
rtl/tcm/ams_secded_correct.sv
rtl/tcm/ams_secded_dec.sv
formal/common/ams_ram72_free.sv
rtl/tcm/ams_tcm_init.sv
rtl/tcm/ams_tcm_arb.sv
rtl/tcm/ams_tcm_capture.sv
rtl/tcm/ams_tcm_scrub.sv
rtl/tcm/ams_itcm.sv
rtl/tcm/ams_dtcm.sv
formal/common/ams_formal_reset.sv
formal/tcm/ams_itcm_props.sv
formal/tcm/ams_dtcm_props.sv
formal/tcm/ams_itcm_props_bind.sv
formal/tcm/ams_dtcm_props_bind.sv
