# =============================================================================
# heap_member.sby
# Single membership of every child, 21-entry engine
# =============================================================================
# Bounded proof of depth 32 from reset: the RAM clearing and the binding sweep
# take 27 cycles, which leaves 5 cycles of arbitrary records and deletions.

[options]
mode bmc
depth 32

[engines]
abc bmc3

[script]
read_slang --top vhq_heap_formal vhq_pkg.sv vhq_stamp_pkg.sv vhq_ram_pkg.sv vhq_heap_pkg.sv vhq_secded_enc.sv vhq_secded_dec.sv vhq_ram_flops.sv fakeregfile_32x46_formal.sv fakeregfile_128x64.sv vhq_ram_array.sv vhq_ram_1r1w.sv vhq_heap_tree.sv vhq_heap_free.sv vhq_heap_choose.sv vhq_heap.sv vhq_heap_formal.sv
prep -top vhq_heap_formal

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
rtl/vhq_heap_free.sv
rtl/vhq_heap_choose.sv
rtl/vhq_heap.sv
formal/heap/vhq_heap_formal.sv
