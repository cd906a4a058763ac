-f rtl/vhq_ram.f
-f rtl/vhq_macros.f
rtl/vhq_stamp_pkg.sv
rtl/vhq_dwrr_pkg.sv
rtl/vhq_heap_pkg.sv
rtl/vhq_integ_audit.sv
rtl/chk/vhq_ram_1r1w_chk.sv
rtl/chk/vhq_integ_audit_chk.sv
dv/integ/vhq_integ_audit_bind.sv
dv/integ/tb_integ_audit.sv
