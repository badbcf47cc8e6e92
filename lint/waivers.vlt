`verilator_config
// Lint waivers for the full design, each with its reason

// The package holds constants and helpers for units of the next release
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/qtm_pkg.sv"

