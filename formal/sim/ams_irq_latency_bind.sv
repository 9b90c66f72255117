// Interrupt latency checker bind
bind ams_irq ams_irq_latency_checker #(.NUM_IRQ(NUM_IRQ)) u_irq_latency_checker (.*);
