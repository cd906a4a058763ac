rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_integ_rebuild_pkg.sv
rtl/vhq_rst_sync.sv
rtl/vhq_secded_enc.sv
rtl/vhq_secded_dec.sv
rtl/vhq_ram_flops.sv
rtl/vhq_ram_array.sv
rtl/vhq_ram_1r1w.sv
rtl/vhq_mode_move.sv
