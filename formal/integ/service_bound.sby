# =============================================================================
# service_bound.sby
# Service bound of a backlogged child, four-subscriber DWRR group
# =============================================================================
# Bounded proof of depth 28 from reset. Four committed, unshaped children in
# one group, full-size frames and a quantum of one frame, so each visit is
# one decision. While the watched child is backlogged and waits, at most
# three visits of other children start. The RAMs are the model of
# formal/common. Within 28 cycles the watched child waits through at most
# one other visit, so the bound holds on every trace of that length but is
# not approached; the solver time doubles with every cycle past 28.

[options]
mode bmc
depth 28

[engines]
abc bmc3

[script]
read_slang --top vhq_integ_service_fv vhq_pkg.sv vhq_ram_pkg.sv vhq_ram_1r1w_fv.sv vhq_dwrr_pkg.sv vhq_dwrr_free.sv vhq_dwrr_outq.sv vhq_dwrr_credit.sv vhq_dwrr_plan.sv vhq_dwrr_target.sv vhq_dwrr_wheel.sv vhq_dwrr_park.sv vhq_dwrr_report.sv vhq_dwrr_refile.sv vhq_dwrr_flush.sv vhq_dwrr.sv vhq_integ_service_chk.sv vhq_integ_service_fv.sv
prep -top vhq_integ_service_fv

[files]
rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
formal/common/vhq_ram_1r1w_fv.sv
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
rtl/chk/vhq_integ_service_chk.sv
formal/integ/vhq_integ_service_fv.sv
