// Programs without a stacked mret, bind for the whole hart
bind ams_core ams_stack_save_env u_stack_save_env (
    .rst_ni(rst_ni),
    .wb_mret_i    (u_backend.wb_entry[0].valid
                   && u_backend.wb_entry[0].dec.cls == ams_pkg::CLASS_SYSTEM
                   && u_backend.wb_entry[0].dec.sys_op == ams_pkg::SYS_MRET
                   && !u_backend.wb_entry[0].exc.valid),
    .frame_i(u_backend.u_wb_ctrl.u_csr.u_stack.frame_q),
    .restore_i(u_backend.u_wb_ctrl.u_stack.restore_busy_o),
    .issue_valid_i(u_backend.u_wb_ctrl.u_stack.issue_q.valid),
    .data_valid_i(u_backend.u_wb_ctrl.u_stack.data_q.valid),
    .status_good_i(u_backend.u_wb_ctrl.u_stack.status_good_q)
);
