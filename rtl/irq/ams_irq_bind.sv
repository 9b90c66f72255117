// Interrupt controller checker bind
bind ams_irq ams_irq_checker #(
    .NUM_IRQ(NUM_IRQ)
) u_irq_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_o          (req_o),
    .req_id_o       (req_id_o),
    .req_prio_o     (req_prio_o),
    .take_i         (take_i),
    .mret_i         (mret_i),
    .restore_i      (restore_i),
    .restore_level_i(restore_level_i),
    .restore_saved_i(restore_saved_i),
    .exception_i    (exception_i),
    .chain_o        (chain_o),
    .chain_id_o     (chain_id_o),
    .chain_take_i   (chain_take_i),
    .req_vector_o   (req_vector_o),
    .chain_vector_o (chain_vector_o),
    .level_o        (level_o),
    .wake_o         (wake_o),
    .csr_hit_o      (csr_hit_o),
    .csr_write      (csr_write),
    .flush_c0       (flush_c0),
    .enable_q       (enable_q),
    .edge_pend_q    (edge_pend_q),
    .irq_rise_c0    (irq_rise_c0),
    .thresh_q       (thresh_q),
    .saved_q        (saved_q),
    .vec_base_q     (vec_base_q)
);
