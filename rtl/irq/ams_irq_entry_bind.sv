// Interrupt entry checker bind
bind ams_core ams_irq_entry_checker u_irq_entry_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tcm_ready_i(tcm_ready_i),
    .freeze_i(freeze_i),
    .take_i(backend_irq_take),
    .chain_take_i(backend_irq_chain_take),
    .slot_hold_i(slot_hold_o),
    .vector_done_i(fetch_backend_vector_done),
    .issue_cnt_i(id_fetch_issue_cnt),
    .mem_held_i(u_backend.stack_mem_hold && ams_backend_pkg::is_mem(u_backend.id_decoded[0].cls)),
    .redirect_vector_i(u_backend.redirect_vector_q),
    .redirect_valid_i(u_backend.redirect_q.valid),
    .if1_vector_i(u_fetch.u_if1.if1_vector_q),
    .if2_vector_i(u_fetch.if2_vector_q),
    .if3_vector_i(u_fetch.if3_vector_q)
);
