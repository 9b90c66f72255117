rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/irq/ams_irq_pkg.sv
rtl/irq/ams_irq_tree.sv
rtl/irq/ams_irq.sv
