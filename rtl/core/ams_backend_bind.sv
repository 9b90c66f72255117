// Back end checker bind. It goes into the hart rather than the back end
// because only the hart has FETCH_QUEUE_DEPTH, which the checker needs.
bind ams_core ams_backend_checker #(
    .FETCH_QUEUE_DEPTH(FETCH_QUEUE_DEPTH)
) u_backend_checker (
    .clk_i          (u_backend.clk_i),
    .rst_ni         (u_backend.rst_ni),
    .freeze_i       (u_backend.stage_freeze),
    .running_q      (u_backend.running_q),
    .fetch_instr_i  (u_backend.fetch_instr_i),
    .id_decoded     (u_backend.id_decoded),
    .id_issue       (u_backend.id_issue),
    .redirect_valid (u_backend.redirect_q.valid),
    .ex_redirect_odd(u_backend.ex_redirect && u_backend.ex_redirect_target[0]),
    .wb_redirect_odd(u_backend.wb_redirect && u_backend.wb_redirect_target[0]),
    .issue_frozen   (u_backend.issue_frozen),
    .issue_released (u_backend.issue_released),
    .div_busy       (u_backend.div_busy),
    .div_busy_unit  (u_backend.div_busy_unit),
    .div_done       (u_backend.div_done),
    .div_entry      (u_backend.div_entry_q),
    .ex_q           (u_backend.ex_entry),
    .wb_q           (u_backend.wb_entry),
    .regfile_we     (u_backend.regfile_we),
    .regfile_waddr  (u_backend.regfile_waddr),
    .regfile_raddr  (u_backend.regfile_raddr),
    .fpu_valid_wb   (u_backend.fpu_valid_wb_i),
    .fpu_iter_busy  (u_backend.fpu_iter_busy_i),
    .fflags         (u_backend.csr_fflags),
    .debug_halted   (u_backend.dbg_halted_o),
    .stack_restore  (u_backend.u_wb_ctrl.stack_commit),
    .commit_trace_o (u_backend.commit_trace_o)
);
