// Slot counter checker bind
bind ams_slot_counter ams_slot_counter_checker u_slot_counter_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .hold_i(hold_i),
    .slot_o(slot_o),
    .owed_q(owed_q)
);
