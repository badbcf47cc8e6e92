`verilator_config
// Lint waivers for the full design, each with its reason

// The package holds constants and helpers for units of the next release
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/qtm_pkg.sv"

// The read comparator is not in this release, so the slices' read side is idle at the top
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/qtm_memr_if.sv"
