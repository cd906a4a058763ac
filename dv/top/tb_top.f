-f rtl/vhq_top.f
dv/top/vhq_tb_pkg.sv
dv/top/vhq_tb_regs_pkg.sv
dv/top/vhq_tb_tod.sv
dv/top/vhq_tb_qm.sv
dv/top/vhq_tb_mac.sv
dv/top/vhq_tb_axi.sv
+incdir+dv/top
rtl/chk/vhq_succ_chk.sv
rtl/chk/vhq_shaper_chk.sv
rtl/chk/vhq_integ_chk.sv
rtl/chk/vhq_integ_rebuild_chk.sv
rtl/chk/vhq_integ_loc_chk.sv
rtl/chk/vhq_slot_mon.sv
rtl/chk/vhq_port_pass_chk.sv
dv/top/vhq_top_bind.sv
rtl/chk/vhq_stats_chk.sv
dv/stats/vhq_stats_bind.sv
rtl/chk/vhq_gate_chk.sv
dv/gate/vhq_gate_bind.sv
rtl/chk/vhq_csel_chk.sv
rtl/chk/vhq_csel_shape_chk.sv
rtl/chk/vhq_csel_outq_chk.sv
dv/csel/vhq_csel_bind.sv
rtl/chk/vhq_port_chk.sv
dv/port/vhq_port_bind.sv
rtl/chk/vhq_qtab_chk.sv
dv/qtab/vhq_qtab_bind.sv
rtl/chk/vhq_ram_1r1w_chk.sv
dv/ram/vhq_ram_bind.sv
rtl/chk/vhq_mode_route_chk.sv
rtl/chk/vhq_head_merge_chk.sv
rtl/chk/vhq_reconf_bind_chk.sv
rtl/chk/vhq_mode_move_chk.sv
dv/reconf/vhq_reconf_bind_checks.sv
rtl/chk/vhq_csr_chk.sv
rtl/chk/vhq_errlog_chk.sv
rtl/chk/vhq_reconf_chk.sv
rtl/chk/vhq_ind_route_chk.sv
dv/regs/tb_regs_bind.sv
dv/top/tb_top.sv
