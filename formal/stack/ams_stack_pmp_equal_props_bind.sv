// PMP equality properties, bind for the restore tracker alone
bind ams_stack_restore_track ams_stack_pmp_equal_props #(
    .PMP_ENTRIES(PMP_ENTRIES)
) u_pmp_equal_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .pmp_cfg_i       (pmp_cfg_i),
    .pmp_addr_i      (pmp_addr_i),
    .read_byte_addr_i(read_byte_addr),
    .good_i          (good),
    .good_q_i        (good_q),
    .base_q_i        (base_q),
    .allowed_i       (allowed)
);
