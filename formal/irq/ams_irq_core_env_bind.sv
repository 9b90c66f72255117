// Interrupt entry proof surroundings bind
bind ams_core ams_irq_core_env u_irq_core_env (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tcm_ready_i    (tcm_ready_i),
    .freeze_i       (freeze_i),
    .slot_hold_i    (slot_hold_o),
    .fetch_req_i    (itcm_fetch_req_o.req),
    .fetch_gnt_i    (itcm_fetch_gnt_i),
    .itcm_data_req_i(itcm_data_req_o.req),
    .itcm_data_gnt_i(itcm_data_gnt_i),
    .dtcm_data_req_i(dtcm_data_req_o.req),
    .dtcm_data_gnt_i(dtcm_data_gnt_i),
    .slave_write_i  (itcm_slave_write_i),
    .slot_used_i    (slot_used_i)
);
