rtl/core/ams_backend_pkg.sv
rtl/core/ams_issue.sv
rtl/core/ams_ex_bypass.sv
rtl/core/ams_wb_commit.sv
rtl/core/ams_id_stage.sv
rtl/core/ams_ex_stage.sv
rtl/core/ams_mem_wb.sv
rtl/core/ams_stack_frame.sv
rtl/core/ams_stack.sv
rtl/core/ams_irq_entry.sv
rtl/core/ams_wb_ctrl.sv
rtl/core/ams_backend.sv
