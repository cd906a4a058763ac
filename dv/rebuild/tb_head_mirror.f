-f rtl/vhq_ram.f
-f rtl/vhq_macros.f
rtl/vhq_integ_rebuild_pkg.sv
rtl/vhq_head_mirror.sv
dv/rebuild/tb_head_mirror.sv
