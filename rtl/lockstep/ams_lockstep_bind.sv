// Lockstep unit checker bind
bind ams_lockstep ams_lockstep_checker u_lockstep_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hart_rst_ni   (hart_rst_ni),
    .hart_block_i  (hart_block_i),
    .checker_rst_no(checker_rst_no),
    .main_in_i     (main_in_i),
    .checker_in_o  (checker_in_o),
    .main_out_i    (main_out_i),
    .checker_out_i (checker_out_i),
    .clear_i       (clear_i),
    .test_i        (test_i),
    .error_o       (error_o),
    .groups_o      (groups_o),
    .test_fail_o   (test_fail_o),
    .main_cmp      (main_cmp),
    .checker_cmp   (checker_cmp),
    .test_flip     (test_flip)
);
