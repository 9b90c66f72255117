-f rtl/ams.f
rtl/lockstep/ams_lockstep_checker.sv
rtl/lockstep/ams_lockstep_bind.sv
rtl/pmp/ams_pmp_checker.sv
rtl/pmp/ams_pmp_bind.sv
rtl/fetch/ams_fetch_bind.sv
rtl/fetch/ams_fetch_checker.sv
rtl/fetch/ams_btic_checker.sv
rtl/fetch/ams_btic_bind.sv
rtl/tcm/ams_dtcm_bind.sv
rtl/tcm/ams_dtcm_checker.sv
rtl/tcm/ams_itcm_bind.sv
rtl/tcm/ams_itcm_checker.sv
rtl/tcm/ams_tcm_scrub_bind.sv
rtl/tcm/ams_tcm_scrub_checker.sv
rtl/core/ams_regfile_checker.sv
rtl/core/ams_decoder_checker.sv
rtl/core/ams_mul_checker.sv
rtl/core/ams_div_checker.sv
rtl/core/ams_lsu_checker.sv
rtl/core/ams_backend_checker.sv
rtl/core/ams_backend_bind.sv
rtl/core/ams_issue_checker.sv
rtl/core/ams_issue_bind.sv
rtl/core/ams_stack_checker.sv
rtl/core/ams_stack_bind.sv
rtl/top/ams_slot_counter_checker.sv
rtl/top/ams_slot_counter_bind.sv
rtl/top/ams_hart_isolate_checker.sv
rtl/top/ams_hart_isolate_bind.sv
rtl/top/ams_reset_ctrl_checker.sv
rtl/top/ams_reset_ctrl_bind.sv
rtl/top/ams_top_reset_checker.sv
rtl/top/ams_top_reset_bind.sv
rtl/debug/ams_debug_checker.sv
rtl/debug/ams_debug_bind.sv
rtl/irq/ams_irq_checker.sv
rtl/irq/ams_irq_bind.sv
rtl/irq/ams_irq_entry_checker.sv
rtl/irq/ams_irq_entry_bind.sv
rtl/slave/ams_axi_slave_checker.sv
rtl/slave/ams_axi_slave_write_checker.sv
rtl/slave/ams_axi_slave_read_checker.sv
rtl/slave/ams_axi_slave_bind.sv
rtl/master/ams_axi_master_checker.sv
rtl/master/ams_axi_master_bind.sv
rtl/fpu/ams_fpu_checker.sv
rtl/fpu/ams_fpu_bind.sv
rtl/fpu/ams_fpu_divsqrt_checker.sv
rtl/fpu/ams_fpu_divsqrt_bind.sv
