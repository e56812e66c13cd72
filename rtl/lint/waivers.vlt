`verilator_config

// Checkers observe every port of the module they bind to, whether or not a
// property uses it.
lint_off -rule UNUSEDSIGNAL -file "*_chk.sv"
lint_off -rule UNUSEDPARAM -file "*_chk.sv"

// The package and interfaces serve every unit; a single unit uses only part.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/gen/*"
