// Stacking left off, bind for the back end
bind ams_backend ams_stack_off_env u_stack_off_env (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (u_wb_ctrl.u_csr.u_stack.en_q),
    .frame_i      (u_wb_ctrl.u_csr.u_stack.frame_q),
    .state_i      (u_wb_ctrl.u_stack.state_q),
    .changed_i    (u_wb_ctrl.u_stack.changed_q),
    .fault_i      (u_wb_ctrl.u_stack.fault_q),
    .issue_valid_i(u_wb_ctrl.u_stack.issue_q.valid),
    .data_valid_i (u_wb_ctrl.u_stack.data_q.valid),
    .status_good_i(u_wb_ctrl.u_stack.status_good_q)
);
