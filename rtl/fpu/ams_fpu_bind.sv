// FPU checker bind
bind ams_fpu ams_fpu_checker u_fpu_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .en_i         (en_i),
    .valid_ex_i   (valid_ex_i),
    .op_ex_i      (op_ex_i),
    .rm_ex_i      (rm_ex_i),
    .valid_wb_o   (valid_wb_o),
    .result_wb_o  (result_wb_o),
    .flags_wb_o   (flags_wb_o),
    .iter_start_i (iter_start_i),
    .iter_rm_i    (iter_rm_i),
    .iter_abort_i (iter_abort_i),
    .iter_busy_o  (iter_busy_o),
    .iter_done_o  (iter_done_o),
    .iter_result_o(iter_result_o),
    .iter_flags_o (iter_flags_o)
);
