`verilator_config
// The package holds constants for every unit, and a unit linted alone uses only some.
lint_off -rule UNUSEDPARAM -file "*bsu_pkg.sv"
