rtl/vhq_pkg.sv
rtl/vhq_qtab_fifo.sv
rtl/vhq_mode_route.sv
