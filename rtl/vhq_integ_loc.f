-f rtl/vhq_ram.f
-f rtl/vhq_macros.f
rtl/vhq_integ_pkg.sv
rtl/vhq_integ_child.sv
rtl/vhq_integ_loc.sv
