// Stacking enable held clear, bind for the whole hart
bind ams_core ams_stack_restore_env u_stack_restore_env (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(u_backend.u_wb_ctrl.u_csr.u_stack.en_q)
);
