// Hart isolation checker bind
bind ams_hart_isolate ams_hart_isolate_checker #(.NUM_IRQ(NUM_IRQ)) u_hart_isolate_checker (.*);
