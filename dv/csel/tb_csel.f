-f rtl/vhq_csel.f
-f rtl/vhq_macros.f
rtl/chk/vhq_csel_chk.sv
rtl/chk/vhq_csel_shape_chk.sv
rtl/chk/vhq_csel_outq_chk.sv
dv/csel/vhq_csel_bind.sv
dv/csel/tb_csel.sv
