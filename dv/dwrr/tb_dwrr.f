-f rtl/vhq_dwrr.f
-f rtl/vhq_macros.f
rtl/chk/vhq_dwrr_chk.sv
dv/dwrr/vhq_dwrr_bind.sv
dv/dwrr/tb_dwrr.sv
