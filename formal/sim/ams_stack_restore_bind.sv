// Stacked mret checker bind
bind ams_core ams_stack_restore_checker u_stack_restore_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tcm_ready_i(tcm_ready_i),
    .hart_freeze_i(hart_freeze),
    .mret_ready_i(u_backend.u_wb_ctrl.u_wb_commit.lane0_mret_raw),
    .chain_i(backend_irq_chain_take),
    .mret_pc_i(u_backend.wb_entry[0].pc),
    .commit_i({
      commit_trace_o.lane1.valid && !commit_trace_o.lane1.trap,
      commit_trace_o.lane0.valid && !commit_trace_o.lane0.trap
    }),
    .issue_cnt_i(id_fetch_issue_cnt),
    .debug_enter_i(u_backend.debug_enter),
    .ecc_uncorrectable_i(ecc_uncorrectable_o),
    .stack_frame_i(u_backend.u_wb_ctrl.u_csr.u_stack.frame_q),
    .stack_pframe_i(u_backend.u_wb_ctrl.u_csr.u_stack.pframe_q),
    .regs_i(u_backend.u_regfile.regs_q),
    .mscratch_i(u_backend.u_wb_ctrl.u_csr.mscratch_q),
    .mepc_i({u_backend.u_wb_ctrl.u_csr.mepc_q, 1'b0}),
    .mie_i(u_backend.u_wb_ctrl.u_csr.mstatus_mie_q),
    .mpie_i(u_backend.u_wb_ctrl.u_csr.mstatus_mpie_q),
    .mpp_i(u_backend.u_wb_ctrl.u_csr.mstatus_mpp_q),
    .mprv_i(u_backend.u_wb_ctrl.u_csr.mstatus_mprv_q),
    .priv_i(u_backend.u_wb_ctrl.u_csr.priv_q),
    .debug_priv_i(u_backend.u_wb_ctrl.u_debug.dcsr_prv_q),
    .level_i(u_irq.level_q),
    .saved_level_i(u_irq.saved_q),
    .fcsr_i({u_backend.u_wb_ctrl.u_csr.u_float.frm_q, u_backend.u_wb_ctrl.u_csr.u_float.fflags_q}),
    .mcause_int_i(u_backend.u_wb_ctrl.u_csr.mcause_int_q),
    .mcause_code_i(u_backend.u_wb_ctrl.u_csr.mcause_code_q),
    .mtval_i(u_backend.u_wb_ctrl.u_csr.mtval_q),
    .pmp_cfg_i(backend_pmp_cfg),
    .pmp_addr_i(backend_pmp_addr),
    .dtcm_req_i(dtcm_data_req_o),
    .dtcm_rdata_i(dtcm_rdata_i),
    .regfile_we_i(regfile_we_o),
    .regfile_waddr_i(regfile_waddr_o),
    .regfile_wdata_i(regfile_wdata_o),
    .mret_start_i(u_backend.u_wb_ctrl.u_stack.mret_start_i),
    .seq_state_i(u_backend.u_wb_ctrl.u_stack.state_q),
    .seq_index_i(u_backend.u_wb_ctrl.u_stack.index_q),
    .seq_base_i(u_backend.u_wb_ctrl.u_stack.base_q),
    .seq_addr_i(u_backend.u_wb_ctrl.u_stack.addr_q),
    .seq_stop_i(u_backend.u_wb_ctrl.u_stack.stop_q),
    .seq_issue_valid_i(u_backend.u_wb_ctrl.u_stack.issue_q.valid),
    .seq_issue_denied_i(u_backend.u_wb_ctrl.u_stack.issue_q.denied),
    .seq_issue_index_i(u_backend.u_wb_ctrl.u_stack.issue_q.index),
    .seq_issue_addr_i(u_backend.u_wb_ctrl.u_stack.issue_q.word_addr),
    .seq_data_valid_i(u_backend.u_wb_ctrl.u_stack.data_q.valid),
    .seq_data_bad_i(u_backend.u_wb_ctrl.u_stack.data_q.bad),
    .seq_data_ecc_i(u_backend.u_wb_ctrl.u_stack.data_q.ecc),
    .seq_data_index_i(u_backend.u_wb_ctrl.u_stack.data_q.index),
    .seq_data_i(u_backend.u_wb_ctrl.u_stack.data_q.data),
    .seq_status_word_i(u_backend.u_wb_ctrl.u_stack.status_word_q),
    .seq_status_good_i(u_backend.u_wb_ctrl.u_stack.status_good_q),
    .wb_mret_i(u_backend.wb_entry[0].valid
               && u_backend.wb_entry[0].dec.cls == ams_pkg::CLASS_SYSTEM
               && u_backend.wb_entry[0].dec.sys_op == ams_pkg::SYS_MRET
               && !u_backend.wb_entry[0].exc.valid),
    .younger_empty_i(!u_backend.wb_entry[1].valid && !u_backend.mem_entry[0].valid
                     && !u_backend.mem_entry[1].valid && !u_backend.ex_entry[0].valid
                     && !u_backend.ex_entry[1].valid),
    .slot_hold_i(slot_hold_o),
    .periph_stall_i(backend_periph_stall),
    .divider_idle_i(u_backend.u_ex_stage.u_div.state_q == '0),
    .divide_waiting_i(u_backend.div_entry_q.valid),
    .halted_i(u_backend.u_wb_ctrl.dbg_halted_o),
    .vector_busy_i(u_backend.redirect_vector_q || u_fetch.u_if1.if1_vector_q
                   || u_fetch.if2_vector_q || u_fetch.if3_vector_q
                   || fetch_backend_vector_done),
    .take_i(backend_irq_take),
    .entry_chain_i(backend_irq_chain_take),
    .vector_done_i(fetch_backend_vector_done),
    .redirect_vector_i(u_backend.redirect_vector_q),
    .redirect_valid_i(u_backend.redirect_q.valid),
    .if1_vector_i(u_fetch.u_if1.if1_vector_q),
    .if2_vector_i(u_fetch.if2_vector_q),
    .if3_vector_i(u_fetch.if3_vector_q),
    .system_without_rd_i(!(u_backend.ex_entry[0].valid && u_backend.ex_entry[0].dec.cls == ams_pkg::CLASS_SYSTEM
                            && u_backend.ex_entry[0].dec.rd_en)
                         && !(u_backend.ex_entry[1].valid && u_backend.ex_entry[1].dec.cls == ams_pkg::CLASS_SYSTEM
                            && u_backend.ex_entry[1].dec.rd_en)
                         && !(u_backend.mem_entry[0].valid && u_backend.mem_entry[0].dec.cls == ams_pkg::CLASS_SYSTEM
                            && u_backend.mem_entry[0].dec.rd_en)
                         && !(u_backend.mem_entry[1].valid && u_backend.mem_entry[1].dec.cls == ams_pkg::CLASS_SYSTEM
                            && u_backend.mem_entry[1].dec.rd_en)
                         && !(u_backend.wb_entry[0].valid && u_backend.wb_entry[0].dec.cls == ams_pkg::CLASS_SYSTEM
                            && u_backend.wb_entry[0].dec.rd_en)
                         && !(u_backend.wb_entry[1].valid && u_backend.wb_entry[1].dec.cls == ams_pkg::CLASS_SYSTEM
                            && u_backend.wb_entry[1].dec.rd_en)),
    .return_ready_i(u_backend.u_issue.run_i && !u_backend.u_issue.redirect_valid_i
                    && u_backend.u_issue.released_o && !u_backend.u_issue.frozen_o
                    && u_backend.u_issue.fetch_instr_i[0].valid && u_backend.u_issue.ready[0]
                    && u_backend.u_issue.rm_ready[0]
                    && !(u_backend.u_issue.mem_op[0]
                         && (u_backend.u_issue.store_issued_q || u_backend.u_issue.mem_hold_i))),
    .issue_blocked_i(u_backend.u_issue.div_busy_i),
    .slave_write_i(itcm_slave_write_i),
    .debug_hold_i(u_backend.debug_issue_hold)
);
