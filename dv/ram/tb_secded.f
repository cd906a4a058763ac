-f rtl/vhq_ram.f
dv/ram/tb_secded.sv
