rtl/core/ams_lsu.sv
rtl/core/ams_csr_counters.sv
rtl/core/ams_csr_pmp_regs.sv
rtl/core/ams_csr_float.sv
rtl/core/ams_csr_stack.sv
rtl/core/ams_csr.sv
