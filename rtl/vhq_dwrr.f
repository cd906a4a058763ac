rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_secded_enc.sv
rtl/vhq_secded_dec.sv
rtl/vhq_ram_flops.sv
rtl/vhq_ram_array.sv
rtl/vhq_ram_1r1w.sv
rtl/vhq_dwrr_pkg.sv
rtl/vhq_dwrr_free.sv
rtl/vhq_dwrr_outq.sv
rtl/vhq_dwrr_credit.sv
rtl/vhq_dwrr_plan.sv
rtl/vhq_dwrr_target.sv
rtl/vhq_dwrr_wheel.sv
rtl/vhq_dwrr_park.sv
rtl/vhq_dwrr_report.sv
rtl/vhq_dwrr_refile.sv
rtl/vhq_dwrr_flush.sv
rtl/vhq_dwrr.sv
