-f rtl/vhq_ram.f
rtl/vhq_shaper_pkg.sv
rtl/vhq_shaper_prof.sv
rtl/vhq_shaper_map.sv
rtl/vhq_shaper_early.sv
rtl/vhq_shaper_bucket.sv
rtl/vhq_shaper_wheel.sv
rtl/vhq_shaper.sv
