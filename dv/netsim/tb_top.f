dv/top/vhq_tb_pkg.sv
dv/top/vhq_tb_regs_pkg.sv
dv/top/vhq_tb_tod.sv
dv/top/vhq_tb_qm.sv
dv/top/vhq_tb_mac.sv
dv/top/vhq_tb_axi.sv
+incdir+dv/top
dv/top/tb_top.sv
