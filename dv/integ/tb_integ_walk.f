-f rtl/vhq_ram.f
rtl/vhq_stamp_pkg.sv
rtl/vhq_dwrr_pkg.sv
rtl/vhq_integ_walk.sv
rtl/chk/vhq_integ_walk_chk.sv
dv/integ/vhq_integ_walk_bind.sv
dv/integ/tb_integ_walk.sv
