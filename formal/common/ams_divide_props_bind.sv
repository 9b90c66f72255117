// Divider invariants bind
bind ams_backend ams_divide_props u_divide_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .stage_en_i       (stage_en),
    .wb_redirect_i    (wb_redirect),
    .div_abort_i      (div_abort),
    .div_state_i      (u_ex_stage.u_div.state_q),
    .div_count_i      (u_ex_stage.u_div.count_q),
    .div_entry_valid_i(div_entry_q.valid && (div_entry_q.dec.cls == ams_pkg::CLASS_DIV)),
    .wfi_wait_i       (wfi_wait),
    .halted_i         (u_wb_ctrl.dbg_halted_o),
    .mem_div_i        ((mem_entry[0].valid && (mem_entry[0].dec.cls == ams_pkg::CLASS_DIV)) ||
                       (mem_entry[1].valid && (mem_entry[1].dec.cls == ams_pkg::CLASS_DIV))),
    .wb_entry_i       (wb_entry),
    .mem_entry_i      (mem_entry),
    .ex_entry_i       (ex_entry)
);
