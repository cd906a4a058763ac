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
rtl/chk/vhq_slot_mon.sv
dv/top/vhq_top_bind.sv
rtl/chk/vhq_stats_chk.sv
dv/stats/vhq_stats_bind.sv
rtl/chk/vhq_gate_chk.sv
dv/gate/vhq_gate_bind.sv
dv/top/tb_top.sv
