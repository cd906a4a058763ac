# =============================================================================
# heap_member.sby
# Single membership of every child, 21-entry engine
# =============================================================================
# Bounded proof of depth 24 from reset. The RAMs are the model of formal/common
# (cleared at reset, no error correction). The binding sweep ends eight
# cycles after reset, and the 16 cycles left hold about six records or
# deletions.

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang --top vhq_heap_formal vhq_pkg.sv vhq_ram_pkg.sv vhq_stamp_pkg.sv vhq_heap_pkg.sv vhq_ram_1r1w_fv.sv vhq_heap_tree.sv vhq_heap_free.sv vhq_heap_choose.sv vhq_heap_transfer.sv vhq_heap_report.sv vhq_heap.sv vhq_heap_formal.sv
prep -top vhq_heap_formal

[files]
rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_stamp_pkg.sv
rtl/vhq_heap_pkg.sv
formal/common/vhq_ram_1r1w_fv.sv
rtl/vhq_heap_tree.sv
rtl/vhq_heap_free.sv
rtl/vhq_heap_choose.sv
rtl/vhq_heap_transfer.sv
rtl/vhq_heap_report.sv
rtl/vhq_heap.sv
formal/heap/vhq_heap_formal.sv
