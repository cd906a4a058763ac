# =============================================================================
# heap_order.sby
# Heap order at every level of the 21-entry tree
# =============================================================================
# Bounded proof of depth 11 from reset. The RAMs are the model of formal/common
# (cleared at reset, no error correction), so passes may start four cycles
# after reset, and the 7 cycles left hold up to 7 passes, one a cycle, each
# overlapping the next, or fewer passes followed by the reads of the root
# minima's nodes. Depth 13 was run again on the split root and had not
# finished frame 12 after an hour.

[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang --top vhq_heap_tree_formal vhq_pkg.sv vhq_ram_pkg.sv vhq_stamp_pkg.sv vhq_heap_pkg.sv vhq_ram_1r1w_fv.sv vhq_heap_tree.sv vhq_heap_tree_formal.sv
prep -top vhq_heap_tree_formal

[files]
rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_stamp_pkg.sv
rtl/vhq_heap_pkg.sv
formal/common/vhq_ram_1r1w_fv.sv
rtl/vhq_heap_tree.sv
formal/heap/vhq_heap_tree_formal.sv
