-f rtl/vhq_ram.f
rtl/vhq_reconf_pkg.sv
rtl/vhq_errlog.sv
rtl/vhq_reconf_ram.sv
rtl/vhq_reconf_flops.sv
rtl/vhq_reconf_seq.sv
rtl/vhq_reconf.sv
rtl/vhq_ind_route.sv
rtl/vhq_csr.sv
