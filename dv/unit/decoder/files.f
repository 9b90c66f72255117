rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/core/ams_rvc_expand.sv
rtl/core/ams_decoder.sv
rtl/core/ams_decoder_checker.sv
dv/unit/decoder/tb_decoder.sv
dv/cov/ams_decoder_cover.sv
