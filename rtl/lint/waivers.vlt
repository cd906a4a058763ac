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

// The top carries the sizes and options of units that are not built yet (heap
// engines, statistics), so the integrator's configuration stays stable.
lint_off -rule UNUSEDPARAM -file "*/vhq_top.sv" -match "*NUM_CLASSES*"
lint_off -rule UNUSEDPARAM -file "*/vhq_top.sv" -match "*NUM_HEAPS*"
lint_off -rule UNUSEDPARAM -file "*/vhq_top.sv" -match "*HEAP_LEVELS*"

// The scrubber port of the queue table waits for the integrity unit, so its
// ready output is left open.
lint_off -rule PINCONNECTEMPTY -file "*/vhq_top.sv" -match "*integ_qtab_scrub_ready*"

// The synchronized reset is meant to drive asynchronous resets downstream.
lint_off -rule SYNCASYNCNET -file "*/vhq_rst_sync.sv"

// The activation test of the DWRR engine takes a whole operation and reads
// four of its fields.
lint_off -rule UNUSEDSIGNAL -file "*/vhq_dwrr_pkg.sv" -match "*'op'*"
