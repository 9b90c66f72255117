-f rtl/ams.f
formal/common/ams_formal_reset.sv
formal/irq/ams_irq_entry_props.sv
formal/irq/ams_irq_entry_props_bind.sv
