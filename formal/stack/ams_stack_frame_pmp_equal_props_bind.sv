// PMP equality properties, bind for the frame tracker alone
bind ams_stack_frame_track ams_stack_frame_pmp_equal_props #(
    .PMP_ENTRIES(PMP_ENTRIES)
) u_pmp_equal_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .pmp_cfg_i        (pmp_cfg_i),
    .pmp_addr_i       (pmp_addr_i),
    .write_byte_addr_i(write_byte_addr),
    .write_due_i      (write_due_o),
    .good_now_i       (good_now),
    .good_q_i         (good_o),
    .base_q_i         (base_o),
    .write_allowed_i  (write_allowed)
);
