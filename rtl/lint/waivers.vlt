// =============================================================================
// waivers.vlt
// Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package sizes every struct for the full build. Reduced builds and units
// that are not built yet leave some of its limits unused.
lint_off -rule UNUSEDPARAM -file "*/vhq_pkg.sv"
