dv/cov/ams_tcm_cover.sv
dv/cov/ams_slave_cover.sv
dv/cov/ams_master_cover.sv
dv/cov/ams_irq_cover.sv
dv/cov/ams_pmp_cover.sv
dv/cov/ams_debug_cover.sv
dv/cov/ams_csr_cover.sv
dv/cov/ams_lsu_cover.sv
dv/cov/ams_issue_cover.sv
dv/cov/ams_decoder_cover.sv
dv/cov/ams_muldiv_cover.sv
dv/cov/ams_fpu_cover.sv
dv/cov/ams_fetch_cover.sv
dv/cov/ams_top_cover.sv
dv/cov/ams_lockstep_cover.sv
dv/cov/ams_lockstep_block_cover.sv
dv/cov/ams_stack_cover.sv
formal/common/ams_stack_frame_pkg.sv
formal/common/ams_stack_frame_track.sv
formal/sim/ams_stack_frame_checker.sv
formal/sim/ams_stack_frame_bind.sv
formal/common/ams_stack_restore_track.sv
formal/sim/ams_stack_restore_checker.sv
formal/sim/ams_stack_restore_bind.sv
