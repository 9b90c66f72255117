// Mutant M005 shadow divider bind, its abort as the mutated line writes it
bind ams_backend ams_m005_shadow u_m005_shadow (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .en_i(u_ex_stage.u_div.en_i),
    .start_i(u_ex_stage.u_div.start_i),
    .op_i(u_ex_stage.u_div.op_i),
    .a_i(u_ex_stage.u_div.a_i),
    .b_i(u_ex_stage.u_div.b_i),
    .abort_i              (stage_en && ((wb_redirect) || div_flush || slave_refetch
                                        || ((irq_take_o || debug_enter) && div_entry_q.valid
                                            && !div_done))),
    .real_busy_i(u_ex_stage.u_div.busy_o),
    .real_done_i(u_ex_stage.u_div.done_o),
    .real_result_i(u_ex_stage.u_div.result_o),
    .real_state_i(u_ex_stage.u_div.state_q),
    .real_count_i(u_ex_stage.u_div.count_q),
    .real_quotient_i(u_ex_stage.u_div.quotient_q),
    .real_remainder_i(u_ex_stage.u_div.remainder_q),
    .real_divisor_i(u_ex_stage.u_div.divisor_q),
    .real_divisor_triple_i(u_ex_stage.u_div.divisor_triple_q),
    .real_select_i({
      u_ex_stage.u_div.remainder_select_q,
      u_ex_stage.u_div.negate_quotient_q,
      u_ex_stage.u_div.negate_remainder_q
    })
);
