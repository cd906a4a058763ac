-f rtl/vhq_ram.f
rtl/vhq_stats_regs.sv
rtl/vhq_stats.sv
