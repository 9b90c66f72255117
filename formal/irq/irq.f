rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/irq/ams_irq_pkg.sv
rtl/irq/ams_irq_tree.sv
rtl/irq/ams_irq.sv
formal/common/ams_formal_reset.sv
formal/irq/ams_irq_props.sv
formal/irq/ams_irq_props_bind.sv
