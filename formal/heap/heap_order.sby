# =============================================================================
# heap_order.sby
# Heap order at every level of the 21-entry tree
# =============================================================================
# Bounded proof of depth 13 from reset: reset and the RAM clearing take 8 cycles,
# which leaves 6 cycles of arbitrary passes, one a cycle.

[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_slang --top vhq_heap_tree_formal vhq_pkg.sv vhq_stamp_pkg.sv vhq_ram_pkg.sv vhq_heap_pkg.sv vhq_secded_enc.sv vhq_secded_dec.sv vhq_ram_flops.sv fakeregfile_32x46_formal.sv fakeregfile_128x64.sv vhq_ram_array.sv vhq_ram_1r1w.sv vhq_heap_tree.sv vhq_heap_tree_formal.sv
prep -top vhq_heap_tree_formal

[files]
rtl/vhq_pkg.sv
rtl/vhq_stamp_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_heap_pkg.sv
rtl/vhq_secded_enc.sv
rtl/vhq_secded_dec.sv
rtl/vhq_ram_flops.sv
formal/heap/fakeregfile_32x46_formal.sv
rtl/macros/fakeregfile_128x64.sv
rtl/vhq_ram_array.sv
rtl/vhq_ram_1r1w.sv
rtl/vhq_heap_tree.sv
formal/heap/vhq_heap_tree_formal.sv
