rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_secded_enc.sv
rtl/vhq_secded_dec.sv
rtl/vhq_ram_flops.sv
rtl/vhq_ram_array.sv
rtl/vhq_ram_1r1w.sv
rtl/vhq_stamp_pkg.sv
rtl/vhq_shaper_pkg.sv
rtl/vhq_csel_pkg.sv
rtl/vhq_tstamp.sv
rtl/vhq_csel_stamp.sv
rtl/vhq_csel_choose.sv
rtl/vhq_csel_outq.sv
rtl/vhq_csel_shape.sv
rtl/vhq_csel_defer.sv
rtl/vhq_csel.sv
