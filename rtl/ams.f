rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/lib/ams_sync.sv
rtl/lib/ams_rst_sync.sv
rtl/tcm/ams_secded_pkg.sv
rtl/tcm/ams_secded_enc.sv
rtl/tcm/ams_secded_syndrome.sv
rtl/tcm/ams_secded_correct.sv
rtl/tcm/ams_secded_dec.sv
rtl/tcm/ams_ram72.sv
rtl/tcm/ams_slot_counter.sv
rtl/tcm/ams_tcm_init.sv
rtl/tcm/ams_tcm_arb.sv
rtl/tcm/ams_tcm_capture.sv
rtl/tcm/ams_tcm_scrub.sv
rtl/tcm/ams_itcm.sv
rtl/tcm/ams_dtcm.sv
rtl/pmp/ams_pmp.sv
rtl/fetch/ams_fetch_pkg.sv
rtl/fetch/ams_fetch_predecode.sv
rtl/fetch/ams_fetch_queue.sv
rtl/fetch/ams_fetch_aligner.sv
rtl/fetch/ams_fetch_if1.sv
rtl/fetch/ams_btic.sv
rtl/fetch/ams_fetch.sv
rtl/core/ams_alu.sv
rtl/core/ams_branch_cmp.sv
rtl/core/ams_regfile.sv
rtl/core/ams_rvc_expand.sv
rtl/core/ams_decoder.sv
rtl/core/ams_mul.sv
rtl/core/ams_div.sv
rtl/core/ams_lsu.sv
rtl/core/ams_csr_counters.sv
rtl/core/ams_csr_pmp_regs.sv
rtl/core/ams_csr_float.sv
rtl/core/ams_csr_stack.sv
rtl/core/ams_csr.sv
rtl/master/ams_master_pkg.sv
rtl/lockstep/ams_lockstep_pkg.sv
rtl/lockstep/ams_lockstep_in_line.sv
rtl/lockstep/ams_lockstep_out_line.sv
rtl/lockstep/ams_lockstep_compare.sv
rtl/lockstep/ams_lockstep_selftest.sv
rtl/lockstep/ams_lockstep.sv
rtl/fpu/ams_fpu_lzc.sv
rtl/fpu/ams_fpu_unpack.sv
rtl/fpu/ams_fpu_normalize.sv
rtl/fpu/ams_fpu_mul_tree.sv
rtl/fpu/ams_fpu_align.sv
rtl/fpu/ams_fpu_special.sv
rtl/fpu/ams_fpu_add.sv
rtl/fpu/ams_fpu_to_int.sv
rtl/fpu/ams_fpu_round.sv
rtl/fpu/ams_fpu_compare.sv
rtl/fpu/ams_fpu_divsqrt.sv
rtl/fpu/ams_fpu.sv
rtl/core/ams_backend_pkg.sv
rtl/core/ams_issue.sv
rtl/core/ams_ex_bypass.sv
rtl/core/ams_wb_commit.sv
rtl/debug/ams_debug_breakpoint.sv
rtl/debug/ams_debug.sv
rtl/core/ams_id_stage.sv
rtl/core/ams_ex_stage.sv
rtl/core/ams_mem_wb.sv
rtl/core/ams_stack_frame.sv
rtl/core/ams_stack.sv
rtl/core/ams_irq_entry.sv
rtl/core/ams_wb_ctrl.sv
rtl/core/ams_backend.sv
rtl/irq/ams_irq_pkg.sv
rtl/irq/ams_irq_tree.sv
rtl/irq/ams_irq.sv
rtl/slave/ams_axi_slave_pkg.sv
rtl/slave/ams_axi_slave_burst.sv
rtl/slave/ams_axi_slave_read.sv
rtl/slave/ams_axi_slave_write.sv
rtl/slave/ams_axi_slave.sv
rtl/master/ams_axi_master.sv
rtl/top/ams_reset_ctrl.sv
rtl/top/ams_hart_isolate.sv
rtl/top/ams_core.sv
rtl/top/ams_top.sv
