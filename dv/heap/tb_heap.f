-f rtl/vhq_heap.f
-f rtl/vhq_macros.f
rtl/chk/vhq_heap_chk.sv
dv/heap/vhq_heap_bind.sv
dv/heap/tb_heap.sv
