// fdiv.s and fsqrt.s invariants bind
bind ams_core ams_fpu_iter_props u_fpu_iter_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .iter_state_i(u_fpu.u_divsqrt.state_q),
    .iter_count_i(u_fpu.u_divsqrt.count_q),
    .div_state_i (u_backend.u_ex_stage.u_div.state_q),
    .div_entry_i (u_backend.div_entry_q),
    .halted_i    (u_backend.u_wb_ctrl.dbg_halted_o),
    .wb_entry_i  (u_backend.wb_entry),
    .mem_entry_i (u_backend.mem_entry),
    .ex_entry_i  (u_backend.ex_entry)
);
