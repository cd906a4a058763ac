-f rtl/vhq_qtab.f
-f rtl/vhq_macros.f
rtl/chk/vhq_qtab_chk.sv
dv/qtab/vhq_qtab_bind.sv
dv/qtab/tb_qtab.sv
