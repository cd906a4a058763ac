-f rtl/vhq_ram.f
-f rtl/vhq_macros.f
rtl/vhq_integ_loc.sv
