// =============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package sizes every struct for the full build. Reduced builds and units
// that are not built yet leave some of its limits unused.
lint_off -rule UNUSEDPARAM -file "*/vhq_pkg.sv"

// Struct fields named queue are a reserved word of the C++ that Verilator
// writes, which it renames on its own. The name is the interface's own term.
lint_off -rule SYMRSVDWORD -file "*/vhq_pkg.sv"
