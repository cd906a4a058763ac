-f rtl/vhq_ram.f
rtl/vhq_integ_pkg.sv
rtl/vhq_integ_count.sv
rtl/vhq_integ_watch.sv
rtl/vhq_integ_scrub.sv
rtl/vhq_integ.sv
