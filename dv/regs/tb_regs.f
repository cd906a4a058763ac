-f rtl/vhq_regs.f
-f rtl/vhq_macros.f
rtl/chk/vhq_ind_route_chk.sv
rtl/chk/vhq_csr_chk.sv
rtl/chk/vhq_errlog_chk.sv
rtl/chk/vhq_reconf_chk.sv
dv/regs/tb_regs.sv
dv/regs/tb_regs_bind.sv
