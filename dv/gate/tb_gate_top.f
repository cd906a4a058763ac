-f rtl/vhq_top.f
dv/top/vhq_tb_axi.sv
dv/gate/tb_gate_top.sv
