// Float op latency checker bind
bind ams_core ams_fpu_latency_checker u_fpu_latency_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .moving_i       (!hart_freeze),
    .issue_i        (u_backend.id_issue),
    .decoded_i      (u_backend.id_decoded),
    .issue_exc_i    ({u_backend.id_slot[1].exc.valid, u_backend.id_slot[0].exc.valid}),
    .slot_a_pipe1_i (u_backend.slot_a_pipe1),
    .ex_redirect_i  (u_backend.ex_redirect),
    .wb_redirect_i  (u_backend.wb_redirect),
    .slave_refetch_i(u_backend.slave_refetch),
    .halted_i       (u_backend.u_wb_ctrl.dbg_halted_o),
    .wfi_wait_i     (u_backend.wfi_wait),
    .retire_i       (u_backend.u_wb_ctrl.u_wb_commit.pipe_retire),
    .iter_retire_i  (u_backend.u_wb_ctrl.u_wb_commit.div_commit),
    .we_i           (u_backend.regfile_we),
    .waddr_i        (u_backend.regfile_waddr),
    .wdata_i        (u_backend.regfile_wdata),
    .fflags_i       (u_backend.csr_fflags),
    .fpu_valid_wb_i (fpu_backend_valid_wb),
    .fpu_result_i   (fpu_backend_result_wb),
    .fpu_flags_i    (fpu_backend_flags_wb),
    .iter_done_i    (fpu_backend_iter_done),
    .iter_result_i  (fpu_backend_iter_result),
    .iter_flags_i   (fpu_backend_iter_flags),
    .wb_entry_i     (u_backend.wb_entry)
);

