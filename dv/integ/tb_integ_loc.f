-f rtl/vhq_ram.f
-f rtl/vhq_macros.f
rtl/vhq_integ_pkg.sv
rtl/vhq_integ_child.sv
rtl/vhq_integ_loc.sv
rtl/chk/vhq_ram_1r1w_chk.sv
rtl/chk/vhq_integ_loc_chk.sv
dv/integ/vhq_integ_loc_bind.sv
dv/integ/tb_integ_loc.sv
