// ============================================================================
// mtsu.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package declares constants for every build, and each build uses a subset.
lint_off -rule UNUSEDPARAM -file "*/mtsu_pkg.sv"

// Reset is read synchronously only by the disable conditions of assertions.
lint_off -rule SYNCASYNCNET
