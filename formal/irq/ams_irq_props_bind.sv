// Interrupt controller proof properties bind
bind ams_irq ams_irq_props #(.NUM_IRQ(NUM_IRQ)) u_irq_props (.*);
