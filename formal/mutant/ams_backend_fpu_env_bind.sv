// Back end proof FPU surroundings bind
bind ams_backend ams_backend_fpu_env u_backend_fpu_env (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .en_i       (stage_en),
    .start_i    (fpu_iter_start_o),
    .abort_i    (fpu_iter_abort_o),
    .busy_i     (fpu_iter_busy_i),
    .done_i     (fpu_iter_done_i),
    .div_state_i(u_ex_stage.u_div.state_q),
    .div_entry_i(div_entry_q),
    .halted_i   (u_wb_ctrl.dbg_halted_o),
    .wb_entry_i (wb_entry),
    .mem_entry_i(mem_entry),
    .ex_entry_i (ex_entry)
);
