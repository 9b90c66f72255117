// Divide and square root checker bind
bind ams_fpu_divsqrt ams_fpu_divsqrt_checker u_divsqrt_checker (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (en_i),
    .start_i (start_i),
    .abort_i (abort_i),
    .busy_o  (busy_o),
    .done_o  (done_o),
    .result_o(result_o),
    .flags_o (flags_o)
);
