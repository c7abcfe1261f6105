`verilator_config
// Waivers for `verilator --lint-only -Wall`, each with its reason.

// The package defines widths, constants and helpers for every unit and the testbenches; a unit
// uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/fulcrum_pkg.sv"
