rtl/fetch/ams_fetch_pkg.sv
rtl/fetch/ams_fetch_predecode.sv
rtl/fetch/ams_fetch_queue.sv
rtl/fetch/ams_fetch_aligner.sv
rtl/fetch/ams_fetch_if1.sv
rtl/fetch/ams_btic.sv
rtl/fetch/ams_fetch.sv
