`verilator_config
// The package holds shared constants; no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ams_pkg.sv"
// So do the unit packages when a unit is linted on its own
lint_off -rule UNUSEDPARAM -file "*rtl/*/ams_*_pkg.sv"
// Address decode helpers look only at the upper address bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ams_pkg.sv" -match "*'addr'*"
// Parameters kept for units that are not built yet
lint_off -rule UNUSEDPARAM -file "*rtl/top/ams_core.sv" -match "*BTIC_ENTRIES*"
// The commit trace is a simulation-visible point that the testbench reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ams_top.sv" -match "*'commit_trace'*"
