-f rtl/vhq_integ.f
-f rtl/vhq_macros.f
rtl/chk/vhq_ram_1r1w_chk.sv
rtl/chk/vhq_integ_chk.sv
dv/integ/vhq_integ_bind.sv
dv/integ/tb_integ.sv
