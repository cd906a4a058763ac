rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_integ_rebuild_pkg.sv
rtl/vhq_stamp_pkg.sv
rtl/vhq_shaper_pkg.sv
rtl/vhq_csel_pkg.sv
rtl/vhq_dwrr_pkg.sv
rtl/vhq_heap_pkg.sv
rtl/vhq_port_pkg.sv
rtl/vhq_reconf_pkg.sv
rtl/vhq_gate_pkg.sv
rtl/vhq_integ_pkg.sv
-f rtl/vhq_macros.f
dv/netsim/vhq_top.sv
