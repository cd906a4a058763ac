-f rtl/vhq_macros.f
-f rtl/vhq_ram.f
rtl/vhq_integ_rebuild_pkg.sv
rtl/vhq_tstamp.sv
rtl/vhq_qtab_fifo.sv
rtl/vhq_mode_route.sv
rtl/vhq_mode_move.sv
rtl/vhq_head_merge.sv
rtl/vhq_reconf_bind.sv
rtl/chk/vhq_mode_route_chk.sv
rtl/chk/vhq_head_merge_chk.sv
rtl/chk/vhq_reconf_bind_chk.sv
rtl/chk/vhq_mode_move_chk.sv
dv/reconf/vhq_reconf_bind_checks.sv
dv/reconf/tb_reconf.sv
