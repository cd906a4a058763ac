rtl/vhq_pkg.sv
rtl/vhq_stamp_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_heap_pkg.sv
rtl/vhq_secded_enc.sv
rtl/vhq_secded_dec.sv
rtl/vhq_ram_flops.sv
rtl/vhq_ram_array.sv
rtl/vhq_ram_1r1w.sv
rtl/vhq_heap_tree.sv
rtl/vhq_heap_free.sv
rtl/vhq_heap_choose.sv
rtl/vhq_heap_transfer.sv
rtl/vhq_heap_report.sv
rtl/vhq_heap.sv
