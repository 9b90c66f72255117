// Reset control checker bind
bind ams_reset_ctrl ams_reset_ctrl_checker u_reset_ctrl_checker (
    .clk_i          (clk_i),
    .sys_rst_n      (sys_rst_n),
    .hart_rst_no    (hart_rst_no),
    .hart_block_o   (hart_block_o),
    .core_run_q     (core_run_q),
    .core_run_held_q(core_run_held_q)
);
