-f rtl/vhq_port.f
+incdir+dv/port
rtl/chk/vhq_port_chk.sv
dv/port/vhq_port_bind.sv
dv/port/tb_port.sv
