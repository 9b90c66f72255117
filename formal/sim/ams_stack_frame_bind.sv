// Stacked entry checker bind
bind ams_core ams_stack_frame_checker u_stack_frame_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tcm_ready_i(tcm_ready_i),
    .freeze_i(freeze_i),
    .take_i(backend_irq_take),
    .chain_take_i(backend_irq_chain_take),
    .slot_hold_i(slot_hold_o),
    .issue_cnt_i(id_fetch_issue_cnt),
    .issue_mem_i(u_backend.u_issue.mem_op),
    .commit_i({
      commit_trace_o.lane1.valid && !commit_trace_o.lane1.trap,
      commit_trace_o.lane0.valid && !commit_trace_o.lane0.trap
    }),
    .en_before_i(u_backend.u_wb_ctrl.u_csr.u_stack.written_en),
    .before_i({
      u_backend.u_wb_ctrl.u_csr.written_mpie,
      u_backend.u_wb_ctrl.u_csr.written_mpp,
      u_irq.saved_q,
      u_backend.u_wb_ctrl.u_csr.u_stack.written_frame,
      u_backend.u_wb_ctrl.u_csr.u_stack.written_pframe
    }),
    .stack_frame_i(u_backend.u_wb_ctrl.u_csr.u_stack.frame_q),
    .stack_pframe_i(u_backend.u_wb_ctrl.u_csr.u_stack.pframe_q),
    .mpie_i(u_backend.u_wb_ctrl.u_csr.mstatus_mpie_q),
    .mpp_i(u_backend.u_wb_ctrl.u_csr.mstatus_mpp_q),
    .mepc_i({u_backend.u_wb_ctrl.u_csr.mepc_q, 1'b0}),
    .mscratch_i(u_backend.u_wb_ctrl.u_csr.mscratch_q),
    .saved_level_i(u_irq.saved_q),
    .fcsr_i({u_backend.u_wb_ctrl.u_csr.u_float.frm_q, u_backend.u_wb_ctrl.u_csr.u_float.fflags_q}),
    .regs_i(u_backend.u_regfile.regs_q),
    .mcause_int_i(u_backend.u_wb_ctrl.u_csr.mcause_int_q),
    .mcause_code_i(u_backend.u_wb_ctrl.u_csr.mcause_code_q),
    .mtval_i(u_backend.u_wb_ctrl.u_csr.mtval_q),
    .pmp_cfg_i(backend_pmp_cfg),
    .pmp_addr_i(backend_pmp_addr),
    .dtcm_req_i(dtcm_data_req_o),
    .regfile_we_i(regfile_we_o),
    .regfile_waddr_i(regfile_waddr_o),
    .regfile_wdata_i(regfile_wdata_o),
    .vector_fault_i(u_backend.u_wb_ctrl.irq_vector_fault),
    .seq_save_i(u_backend.u_wb_ctrl.u_stack.save_o),
    .seq_index_i(u_backend.u_wb_ctrl.u_stack.index_q),
    .seq_restore_i(u_backend.u_wb_ctrl.u_stack.restore_busy_o),
    .wb_mret_i(u_backend.wb_entry[0].valid
               && u_backend.wb_entry[0].dec.cls == ams_pkg::CLASS_SYSTEM
               && u_backend.wb_entry[0].dec.sys_op == ams_pkg::SYS_MRET
               && !u_backend.wb_entry[0].exc.valid),
    .younger_empty_i(!u_backend.wb_entry[1].valid && !u_backend.mem_entry[0].valid
                     && !u_backend.mem_entry[1].valid && !u_backend.ex_entry[0].valid
                     && !u_backend.ex_entry[1].valid),
    .periph_stall_i(backend_periph_stall),
    .divider_idle_i(u_backend.u_ex_stage.u_div.state_q == '0),
    .mret_start_i(u_backend.u_wb_ctrl.u_stack.mret_start_i),
    .hart_freeze_i(hart_freeze),
    .seq_fault_i(u_backend.u_wb_ctrl.u_stack.entry_fault_o),
    .seq_fault_tval_i(u_backend.u_wb_ctrl.u_stack.entry_fault_tval_o),
    .seq_old_sp_i(u_backend.u_wb_ctrl.u_stack.old_sp_q),
    .seq_old_mscratch_i(u_backend.u_wb_ctrl.u_stack.old_mscratch_q),
    .seq_fail_pframe_i(u_backend.u_wb_ctrl.u_stack.fail_pframe_o),
    .seq_changed_i(u_backend.u_wb_ctrl.u_stack.changed_q),
    .seq_base_i(u_backend.u_wb_ctrl.u_stack.base_q),
    .seq_addr_i(u_backend.u_wb_ctrl.u_stack.addr_q),
    .seq_stop_i(u_backend.u_wb_ctrl.u_stack.stop_q),
    .seq_fault_pending_i(u_backend.u_wb_ctrl.u_stack.fault_q),
    .seq_from_user_i(u_backend.u_wb_ctrl.u_stack.from_user_q),
    .seq_before_i({
      u_backend.u_wb_ctrl.u_stack.before_q.mpie,
      u_backend.u_wb_ctrl.u_stack.before_q.mpp,
      u_backend.u_wb_ctrl.u_stack.saved_before_q,
      u_backend.u_wb_ctrl.u_stack.before_q.frame,
      u_backend.u_wb_ctrl.u_stack.before_q.pframe
    }),
    .halted_i(u_backend.u_wb_ctrl.dbg_halted_o),
    .divide_waiting_i(u_backend.div_entry_q.valid),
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
    .seq_issue_valid_i(u_backend.u_wb_ctrl.u_stack.issue_q.valid),
    .seq_issue_denied_i(u_backend.u_wb_ctrl.u_stack.issue_q.denied),
    .seq_issue_index_i(u_backend.u_wb_ctrl.u_stack.issue_q.index),
    .seq_data_valid_i(u_backend.u_wb_ctrl.u_stack.data_q.valid),
    .seq_data_bad_i(u_backend.u_wb_ctrl.u_stack.data_q.bad),
    .seq_data_index_i(u_backend.u_wb_ctrl.u_stack.data_q.index),
    .ex_valid_i({u_backend.ex_entry[1].valid, u_backend.ex_entry[0].valid}),
    .mem_valid_i({u_backend.mem_entry[1].valid, u_backend.mem_entry[0].valid}),
    .wb_valid_i({u_backend.wb_entry[1].valid, u_backend.wb_entry[0].valid}),
    .slot_a_memory_i(u_backend.u_issue.fetch_instr_i[0].valid && u_backend.u_issue.mem_op[0])
);
