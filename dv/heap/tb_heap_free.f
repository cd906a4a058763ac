-f rtl/vhq_heap.f
-f rtl/vhq_macros.f
dv/heap/tb_heap_free.sv
