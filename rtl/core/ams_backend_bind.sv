// Back end checker bind
bind ams_backend ams_backend_checker u_backend_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .freeze_i       (freeze_i),
    .running_q      (running_q),
    .fetch_instr_i  (fetch_instr_i),
    .id_decoded     (id_decoded),
    .id_issue       (id_issue),
    .redirect_valid (redirect_q.valid),
    .issue_frozen   (issue_frozen),
    .issue_released (issue_released),
    .div_busy       (div_busy),
    .div_busy_unit  (div_busy_unit),
    .div_done       (div_done),
    .div_entry_valid(div_entry_q.valid),
    .ex_q           (ex_entry),
    .wb_q           (wb_entry),
    .regfile_we     (regfile_we),
    .regfile_waddr  (regfile_waddr),
    .commit_trace_o (commit_trace_o)
);
