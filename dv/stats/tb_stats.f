-f rtl/vhq_stats.f
-f rtl/vhq_macros.f
rtl/chk/vhq_ram_1r1w_chk.sv
rtl/chk/vhq_stats_chk.sv
dv/ram/vhq_ram_bind.sv
dv/stats/vhq_stats_bind.sv
dv/stats/tb_stats.sv
