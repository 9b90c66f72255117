`verilator_config
// The package holds shared constants; no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ams_pkg.sv"
// So do the unit packages when a unit is linted on its own
lint_off -rule UNUSEDPARAM -file "*rtl/*/ams_*_pkg.sv"
// Address decode helpers look only at the upper address bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ams_pkg.sv" -match "*'addr'*"
// The commit trace is a simulation-visible point that the testbench reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ams_top.sv" -match "*'commit_trace'*"
// The lockstep unit delays the hart reset through two flops as the checker
// hart's reset, so the hart reset is also sampled as data
lint_off -rule SYNCASYNCNET -file "*rtl/top/ams_reset_ctrl.sv" -match "*hart_rst_n_q*"
// Without the checker hart (LOCKSTEP=0) nothing reads the clear or the
// compared outputs of the main hart
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ams_top.sv" -match "*'lockstep_clear_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ams_top.sv" -match "*'main_out'*"
// The FPU package's class helpers look at only some of their argument's fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpu/ams_fpu_pkg.sv" -match "*'value'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpu/ams_fpu_pkg.sv" -match "*'cls'*"
// The leading-zero tree never reads whether its whole word is empty, since
// the padding bit makes that impossible
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpu/ams_fpu_lzc.sv" -match "*'empty'*"
