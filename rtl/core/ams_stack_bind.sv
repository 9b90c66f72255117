// Register stacking checker bind
bind ams_backend ams_stack_checker u_stack_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .hart_freeze_i      (freeze_i),
    .take_i             (u_wb_ctrl.stack_take),
    .save_i             (u_wb_ctrl.stack_save),
    .fault_state_i      (u_wb_ctrl.stack_entry_fault),
    .frame_freeze_i     (frame_freeze),
    .entry_fault_taken_i(u_wb_ctrl.stack_entry_fault_taken),
    .vector_fault_i     (u_wb_ctrl.irq_vector_fault),
    .mret_start_i       (u_wb_ctrl.stack_mret_start),
    .restore_busy_i     (u_wb_ctrl.stack_busy),
    .chain_i            (irq_chain_take_o),
    .commit_i           (u_wb_ctrl.stack_commit),
    .read_fault_i       (u_wb_ctrl.stack_read_fault),
    .slot_hold_i        (slot_hold_o),
    .stack_req_i        (stack_dtcm_req),
    .lsu_req_i          (lsu_dtcm_req),
    .periph_valid_i     (periph_req_o.valid),
    .commit_trace_i     (commit_trace_o),
    .regs_i             (regfile_regs),
    .mscratch_i         (u_wb_ctrl.csr_mscratch)
);
