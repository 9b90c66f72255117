// Core reset checker bind
bind ams_top ams_top_reset_checker #(.NUM_IRQ(NUM_IRQ)) u_top_reset_checker (.*);
