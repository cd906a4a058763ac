-f rtl/vhq_macros.f
rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_secded_enc.sv
rtl/vhq_secded_dec.sv
rtl/vhq_ram_flops.sv
rtl/vhq_ram_array.sv
rtl/vhq_ram_1r1w.sv
rtl/vhq_shaper_pkg.sv
rtl/vhq_shaper_prof.sv
rtl/vhq_shaper_map.sv
rtl/vhq_shaper_early.sv
rtl/vhq_shaper_bucket.sv
rtl/vhq_shaper_wheel.sv
rtl/vhq_shaper.sv
rtl/chk/vhq_shaper_chk.sv
+incdir+dv/shaper
dv/shaper/vhq_shaper_bind.sv
dv/shaper/tb_shaper.sv
