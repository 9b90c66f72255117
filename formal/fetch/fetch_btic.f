rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/tcm/ams_secded_pkg.sv
formal/common/ams_secded_free.sv
rtl/pmp/ams_pmp.sv
rtl/fetch/ams_fetch_pkg.sv
rtl/fetch/ams_fetch_predecode.sv
rtl/fetch/ams_fetch_queue.sv
rtl/fetch/ams_fetch_aligner.sv
rtl/fetch/ams_fetch_if1.sv
rtl/fetch/ams_btic.sv
rtl/fetch/ams_fetch.sv
formal/common/ams_btic_line_pkg.sv
formal/common/ams_formal_reset.sv
formal/fetch/ams_fetch_order_harness.sv
