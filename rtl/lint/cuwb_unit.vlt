`verilator_config
// a unit linted on its own leaves constants of the other units' packages unused
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
