`verilator_config
// Lint waivers for the full design, each with its reason

// The package holds constants and helpers that some units and file lists do not use
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/qtm_pkg.sv"

