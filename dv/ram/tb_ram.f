-f rtl/vhq_ram.f
-f rtl/vhq_macros.f
rtl/chk/vhq_ram_1r1w_chk.sv
dv/ram/vhq_ram_bind.sv
dv/ram/tb_ram.sv
