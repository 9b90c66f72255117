// Debug control checker bind
bind ams_debug ams_debug_checker u_debug_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .en_i           (en_i),
    .halted_q       (halted_q),
    .step_active_q  (step_active_q),
    .step_issued_q  (step_issued_q),
    .dcsr_cause_q   (dcsr_cause_q),
    .issue_i        (issue_i),
    .enter_i        (enter_i),
    .enter_cause_i  (enter_cause_i),
    .resume_i       (resume_i),
    .reg_req_i      (reg_req_i),
    .reg_done_o     (reg_done_o),
    .reg_error_o    (reg_error_o),
    .reg_gpr_we_o   (reg_gpr_we_o),
    .reg_csr_valid_o(reg_csr_valid_o)
);
