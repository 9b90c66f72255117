// Issue control checker bind
bind ams_issue ams_issue_checker u_issue_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hold_i          (hold_i),
    .run_i           (run_i),
    .issue_o         (issue_o),
    .decoded_i       (decoded_i),
    .dynamic_rm_i    (dynamic_rm_i),
    .frm_write_busy_i(frm_write_busy_i),
    .frozen_o        (frozen_o),
    .released_o      (released_o),
    .release_wait_q  (release_wait_q),
    .freeze_q        (freeze_q)
);
